#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the channel Murphi models
# =============================================================================
set -euo pipefail

build_dir="${1:-/tmp/pdm_murphi}"
model_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
time_limit=300

mkdir -p "${build_dir}"
status=0

for model in chan_msg chan_pipe; do
  log="${build_dir}/${model}.log"
  rumur "${model_dir}/${model}.m" -o "${build_dir}/${model}.c"
  cc -O2 -mcx16 -o "${build_dir}/${model}" "${build_dir}/${model}.c" -lpthread

  start=$(date +%s)
  set +e
  timeout "${time_limit}" "${build_dir}/${model}" >"${log}" 2>&1
  rc=$?
  set -e
  elapsed=$(($(date +%s) - start))

  # A time-out, an error or a cover that was never reached is a failure
  if [ "${rc}" -ne 0 ]; then
    echo "${model}: FAIL (exit ${rc} after ${elapsed} s, see ${log})"
    status=1
  elif ! grep -q "No error found" "${log}"; then
    echo "${model}: FAIL (no \"No error found\" line, see ${log})"
    status=1
  elif grep -q "not hit" "${log}"; then
    echo "${model}: FAIL (cover not reached, see ${log})"
    grep "not hit" "${log}"
    status=1
  else
    states=$(grep -Eo "[0-9]+ states, [0-9]+ rules fired" "${log}" | tail -1)
    echo "${model}: PASS (${states}, ${elapsed} s)"
  fi
done

exit "${status}"
