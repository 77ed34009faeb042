#!/usr/bin/env bash
# =============================================================================
# run.sh : Verilator and slang lint at full and reduced size
# =============================================================================

set -uo pipefail
cd "$(dirname "$0")/.."

# Reduced sizes of the layout settings, as name and value pairs
reduced=($(sed -n '/^NFM_REDUCED_PARAMS/,/[^\\]$/p' syn/config.mk |
  sed 's/^NFM_REDUCED_PARAMS *=//; s/\\//g'))
if ((${#reduced[@]} == 0 || ${#reduced[@]} % 2 != 0)); then
  echo "lint: cannot read NFM_REDUCED_PARAMS from syn/config.mk"
  exit 1
fi

# Size parameters a build's top module declares
module_parameters() {
  sed -n "/^module $1\b/,/^) *(/p" "rtl/$1.sv" |
    sed -En 's/^\s*parameter\s+(\w+\s+)*(\w+)\s*=.*/\2/p'
}

failures=0

lint_build() {
  local build=$1 size=$2
  shift 2
  echo "lint $build $size $*"
  verilator --lint-only --quiet -Wall lint/waivers.vlt -F "rtl/$build.f" --top-module "$build" "$@" ||
    failures=$((failures + 1))
  slang --quiet -Werror -F "rtl/$build.f" --top "$build" "$@" ||
    failures=$((failures + 1))
}

for list in rtl/*.f; do
  build=$(basename "$list" .f)
  lint_build "$build" full

  # A build with size parameters is linted again at the reduced size
  declared=$(module_parameters "$build")
  overrides=()
  for ((i = 0; i < ${#reduced[@]}; i += 2)); do
    if grep -qx "${reduced[i]}" <<< "$declared"; then
      overrides+=("-G${reduced[i]}=${reduced[i + 1]}")
    fi
  done
  if [[ $build == nfm_top && ${#overrides[@]} -ne ${#reduced[@]}/2 ]]; then
    echo "lint: nfm_top does not declare every reduced size (${overrides[*]})"
    failures=$((failures + 1))
  fi
  if ((${#overrides[@]} > 0)); then
    lint_build "$build" reduced "${overrides[@]}"
  fi
done

if ((failures > 0)); then
  echo "lint: $failures failing runs"
  exit 1
fi
