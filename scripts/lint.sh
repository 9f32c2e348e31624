#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator and slang lint of every top in both builds
# ============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${JOBS:-$(nproc)}
logs=$(mktemp -d /tmp/mrx_lint.XXXXXX)
trap 'rm -rf "$logs"' EXIT

lint_one() {
  local top=$1 build=$2 status=0
  mapfile -t lines < <("$root/scripts/design_files.sh" "$top" "$build")
  flags=${lines[0]}
  files=("${lines[@]:1}")

  if ! verilator --lint-only -Wall -Wno-DECLFILENAME -I"$root/rtl/common" \
    $flags --top-module "$top" "${files[@]}"; then
    echo "lint: verilator failed on $top ($build)"
    status=1
  fi

  if ! slang --quiet -I "$root/rtl/common" ${flags//-G/-G } --top "$top" "${files[@]}"; then
    echo "lint: slang failed on $top ($build)"
    status=1
  fi
  echo "lint: $top ($build) done"
  return $status
}

# One job per top and build, in the order given
for top in "$@"; do
  for build in large small; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
    (
      set +e
      lint_one "$top" "$build" > "$logs/$top.$build.log" 2>&1
      echo $? > "$logs/$top.$build.rc"
    ) &
  done
done
wait

# A job that left no exit status failed
status=0
for top in "$@"; do
  for build in large small; do
    cat "$logs/$top.$build.log" 2> /dev/null || true
    if [ "$(cat "$logs/$top.$build.rc" 2> /dev/null)" != "0" ]; then
      echo "lint: $top ($build) FAILED"
      status=1
    fi
  done
done

exit $status
