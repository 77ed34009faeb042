#!/usr/bin/env bash
# =============================================================================
# gates.sh : reset check and port-only tests on one netlist
# =============================================================================

set -euo pipefail

unit=${1:?usage: gates.sh unit [build directory]}
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build=$(realpath -m "${2:-$root/build/gates/$unit}")
flow_home=${FLOW_HOME:-/opt/orfs/flow}
python=${PYTHON:-python3}
stdcell=$flow_home/platforms/asap7/verilog/stdcell
netlist=$build/syn/results/asap7/$unit/base/1_2_yosys.v
runner=("$python" "$root/dv/gates/run_gates_unit.py" --unit "$unit")

fail() {
  echo "gates.sh: $*" >&2
  exit 1
}

# -----------------------------------------------------------------------------
# Whole block
# -----------------------------------------------------------------------------

# nfm_top becomes one flat netlist of Yosys generic gates at the size of the
# top-level tests, with the RAM wrappers kept as their RTL models, and runs in
# Verilator. CHECKS=reset-icarus runs the reset check in Icarus as well.
if [[ $unit == nfm_top ]]; then
  for tool in yosys verilator; do
    command -v $tool > /dev/null || fail "$tool not found"
  done
  netlist=$build/nfm_top_gates.v
  mkdir -p "$build"
  if [[ ${SKIP_SYNTH:-0} != 1 ]]; then
    rm -f "$netlist"
    TIMEFORMAT="gates.sh nfm_top synthesis: %0R s wall, %0U s user, %0S s sys"
    time NFM_GATES_BUILD=$build/syn NFM_GATES_NETLIST=$netlist \
      yosys -q -l "$build/syn.log" -c "$root/syn/gates_top.tcl"
  fi
  [[ -s $netlist ]] || fail "missing netlist $netlist"

  failed=()
  for check in ${CHECKS:-reset tests}; do
    arguments=(--check "${check%-icarus}" --netlist "$netlist" --build "$build/sim")
    [[ $check == *-icarus ]] && arguments+=(--simulator icarus)
    TIMEFORMAT="gates.sh nfm_top $check: %0R s wall, %0U s user, %0S s sys"
    time "$python" "$root/dv/gates/run_gates_top.py" "${arguments[@]}" \
      2>&1 | tee "$build/$check.log" || true
    name=${check%-icarus}
    grep -qx "GATES ${name^^} PASS" "$build/$check.log" || failed+=("$check")
  done
  ((${#failed[@]} == 0)) || fail "nfm_top failed: ${failed[*]}"
  echo "gates.sh: nfm_top ${CHECKS:-reset tests} pass"
  exit 0
fi

for tool in iverilog vvp; do
  command -v $tool > /dev/null || fail "$tool not found"
done

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

# Synthesis at the size the unit's tests expect. SKIP_SYNTH=1 keeps a netlist
# already in the build directory. ABC maps with its area script, which is
# several times faster than the speed script, and both checks are functional.
if [[ ${SKIP_SYNTH:-0} != 1 ]]; then
  size=$("${runner[@]}" --size)
  parameters=$("${runner[@]}" --parameters)
  NFM_SIZE=$size NFM_TOP_PARAMS=$parameters ABC_AREA=1 NUM_CORES=${NUM_CORES:-2} \
    "$root/syn/run.sh" "$unit" "$build/syn"
fi
[[ -s $netlist ]] || fail "missing netlist $netlist"

models=("$stdcell"/asap7sc7p5t_*_RVT_*.v "$stdcell/empty.v" "$root/dv/gates/nfm_fakeram_models.v")
for model in "${models[@]}"; do
  [[ -f $model ]] || fail "missing cell model $model"
done

# -----------------------------------------------------------------------------
# Reset check and port-only tests
# -----------------------------------------------------------------------------

# CHECKS=reset or CHECKS=tests runs one of the two.
failed=()
for check in ${CHECKS:-reset tests}; do
  "${runner[@]}" --check $check --netlist "$netlist" --build "$build/sim" "${models[@]}" \
    2>&1 | tee "$build/$check.log" || true
  grep -qx "GATES ${check^^} PASS" "$build/$check.log" || failed+=("$check")
done

((${#failed[@]} == 0)) || fail "$unit failed: ${failed[*]}"
echo "gates.sh: $unit reset check and port-only tests pass"
