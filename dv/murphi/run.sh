#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the channel Murphi models
# =============================================================================
set -euo pipefail

build_dir="${1:-/tmp/pdm_murphi}"
model_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
time_limit=300
threads=2

mkdir -p "${build_dir}"
status=0

# -----------------------------------------------------------------------------
# Settings: name, model, constant changes, expected error or "pass"
# -----------------------------------------------------------------------------
# The settings other than "pass" are rule variants that must fail with the
# named error. They are built from copies in the build folder.
settings=(
  "chan_msg|chan_msg||pass"
  "chan_cross|chan_cross||pass"
  "chan_pipe|chan_pipe||pass"
  "chan_pipe_ecc|chan_pipe|ECC_TRAFFIC=true|pass"
  "cross_late_fill_holds|chan_cross|FILL_FIRST=false BLOCKED_HOLDS=true|deadlock"
  "cross_late_fill_holds_reads|chan_cross|FILL_FIRST=false BLOCKED_HOLDS=true HOST_WRITES=false|deadlock"
  "pipe_fill_freed_at_rd|chan_pipe|ECC_TRAFFIC=true FILL_KEEP=false|read issued without its ECC sector"
)

# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
for setting in "${settings[@]}"; do
  IFS='|' read -r name model changes expect <<<"${setting}"
  source_file="${build_dir}/${name}.m"
  log="${build_dir}/${name}.log"

  cp "${model_dir}/${model}.m" "${source_file}"
  for change in ${changes}; do
    constant="${change%%=*}"
    value="${change#*=}"
    if ! grep -Eq "^  ${constant} +: " "${source_file}"; then
      echo "${name}: FAIL (constant ${constant} not found in ${model}.m)"
      status=1
      continue 2
    fi
    sed -i -E "s/^(  ${constant} +: ).*;/\1${value};/" "${source_file}"
  done

  rumur --threads "${threads}" "${source_file}" -o "${build_dir}/${name}.c"
  cc -O2 -mcx16 -o "${build_dir}/${name}" "${build_dir}/${name}.c" -lpthread

  start=$(date +%s)
  set +e
  timeout "${time_limit}" "${build_dir}/${name}" >"${log}" 2>&1
  rc=$?
  set -e
  elapsed=$(($(date +%s) - start))
  states=$(grep -Eo "[0-9]+ states, [0-9]+ rules fired" "${log}" | tail -1 || true)

  # A time-out, an error or a cover that was never reached is a failure
  if [ "${expect}" = "pass" ]; then
    if [ "${rc}" -ne 0 ]; then
      echo "${name}: FAIL (exit ${rc} after ${elapsed} s, see ${log})"
      status=1
    elif ! grep -q "No error found" "${log}"; then
      echo "${name}: FAIL (no \"No error found\" line, see ${log})"
      status=1
    elif grep -q "not hit" "${log}"; then
      echo "${name}: FAIL (cover not reached, see ${log})"
      grep "not hit" "${log}"
      status=1
    else
      echo "${name}: PASS (${states}, ${elapsed} s)"
    fi

  # A variant must stop on its own error, not on a time-out or another error
  elif [ "${rc}" -eq 124 ]; then
    echo "${name}: FAIL (time-out, the expected \"${expect}\" was not found)"
    status=1
  elif [ "${rc}" -ne 0 ] && sed -n '/error trace for the error/,+2p' "${log}" | grep -q "${expect}"; then
    echo "${name}: PASS (fails as expected with \"${expect}\", ${states}, ${elapsed} s)"
  else
    echo "${name}: FAIL (expected \"${expect}\", exit ${rc}, see ${log})"
    status=1
  fi
done

exit "${status}"
