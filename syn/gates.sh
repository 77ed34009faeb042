#!/usr/bin/env bash
# =============================================================================
# gates.sh : reset and one top-level test on the reduced netlist
# =============================================================================

set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build=$(realpath -m "${1:-$root/build/gates}")
flow_home=${FLOW_HOME:-/opt/orfs/flow}
python=${PYTHON:-python3}
stdcell=$flow_home/platforms/asap7/verilog/stdcell
netlist=$build/syn/results/asap7/nfm_top/base/1_2_yosys.v

fail() {
  echo "gates.sh: $*" >&2
  exit 1
}

for tool in iverilog vvp; do
  command -v $tool > /dev/null || fail "$tool not found"
done

# Netlist of nfm_top at the layout size. SKIP_SYNTH=1 keeps a netlist
# already in the build directory and skips its corner timing.
# ABC maps with its area script here. The speed script runs five rounds of
# restructuring per module and took 45 minutes for the first seven modules
# of the block on a loaded machine. Both checks are functional, so the
# mapping only has to be correct.
if [[ ${SKIP_SYNTH:-0} != 1 ]]; then
  NFM_SIZE=reduced ABC_AREA=1 "$root/syn/run.sh" nfm_top "$build/syn"
fi
[[ -s $netlist ]] || fail "missing netlist $netlist"

models=("$stdcell"/asap7sc7p5t_*_RVT_*.v "$stdcell/empty.v" "$root/dv/gates/nfm_fakeram_models.v")
for model in "${models[@]}"; do
  [[ -f $model ]] || fail "missing cell model $model"
done

# -----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# -----------------------------------------------------------------------------

# The reduced block has about 918,000 cells. Its Icarus compile passed 7 GB
# within four minutes, so run this target on a machine with memory to spare.
mkdir -p "$build/icarus"
iverilog -g2005 -s nfm_gates_tb -o "$build/icarus/nfm_gates_tb.vvp" \
  "${models[@]}" "$netlist" "$root/dv/gates/nfm_gates_tb.v"
vvp -n "$build/icarus/nfm_gates_tb.vvp" | tee "$build/icarus/reset.log" || true
failed=()
grep -qx "GATES RESET PASS" "$build/icarus/reset.log" || failed+=(reset)

# -----------------------------------------------------------------------------
# Top-level test on the netlist in Icarus
# -----------------------------------------------------------------------------

# The test runs in Icarus through cocotb. With the cell models, Verilator
# wrote 199 MB of C++ for the 24,000-cell nfm_exec netlist alone, where
# Icarus compiled it in seconds.
"$python" "$root/dv/gates/run_gates_test.py" --netlist "$netlist" --build "$build/icarus_top" \
  "${models[@]}" | tee "$build/icarus/test.log" || true
grep -qx "GATES TEST PASS" "$build/icarus/test.log" || failed+=("top-level test")

((${#failed[@]} == 0)) || fail "failed: ${failed[*]}"
echo "gates.sh: reset check and top-level test pass"
