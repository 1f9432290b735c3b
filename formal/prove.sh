#!/usr/bin/env bash
# Usage: formal/prove.sh <proof> <work folder>
set -u
proof=$1
work=$2
here=$(cd "$(dirname "$0")" && pwd)

mkdir -p "$work"
command -v sby >/dev/null || { echo "FAIL $proof: sby not found"; exit 1; }

began=$(date +%s)
(cd "$here/$proof" && sby -f -d "$work/$proof" "$proof.sby") > "$work/$proof.log" 2>&1
seconds=$(( $(date +%s) - began ))
status=$(awk '{print $1; exit}' "$work/$proof/status" 2>/dev/null)
status=${status:-ERROR}

# An unconnected checker or design port would be read as a free input
if grep -q "Wire .*\\\\u_.* is used but has no driver" "$work/$proof.log"; then
  grep -m3 "is used but has no driver" "$work/$proof.log"
  echo "FAIL $proof: an instance port is undriven"
  exit 1
fi

# A listed proof that finds a counterexample is a known failure. Anything
# undecided, timed out or broken fails whether listed or not.
reason=$(awk -v name="$proof" '$1 == name {$1 = ""; sub(/^ /, ""); print; exit}' "$here/known_failures.txt")
case $status in
  PASS)
    if [ -n "$reason" ]; then echo "XPASS $proof in ${seconds} s"; else echo "PASS $proof in ${seconds} s"; fi
    ;;
  FAIL)
    grep -m3 "failed assertion" "$work/$proof.log"
    if [ -n "$reason" ]; then
      echo "XFAIL $proof in ${seconds} s: $reason"
    else
      echo "FAIL $proof in ${seconds} s, see $work/$proof.log"
      exit 1
    fi
    ;;
  *)
    echo "FAIL $proof: $status after ${seconds} s, see $work/$proof.log"
    exit 1
    ;;
esac
