#!/usr/bin/env bash
# Elaboration check
set -uo pipefail

here=$(dirname "$0")
accepted=$here/elab_accepted.txt
[ $# -gt 0 ] || { echo "usage: tools/elab_check.sh gatesyn lint ..."; exit 1; }
[ -f "$accepted" ] || { echo "elab: $accepted not found"; exit 1; }

output=$(mktemp)
trap 'rm -f "$output"' EXIT

# Run the check and keep its output
"$@" > "$output" 2>&1
code=$?
cat "$output"
if [ $code -ne 0 ]; then
  echo "elab: gatesyn lint failed (exit $code)"
  exit 1
fi

# Read every line of the output. An unknown value that may reach a decision (SV-217, SV-295)
# fails unless elab_accepted.txt lists its code, file and line.
status=0
ran=0
unknown=0
listed=0
while IFS= read -r line; do
  case $line in
    "generated-by: gatesyn "*)
      ran=1
      ;;
    "Warning: [SV-217] "* | "Warning: [SV-295] "*)
      msg_code=${line#Warning: [}
      msg_code=${msg_code%%]*}
      place=${line#Warning: \[$msg_code\] }
      place=${place%%: *}
      if grep -qxF "$msg_code $place" <(grep -v '^\s*\(#\|$\)' "$accepted"); then
        listed=$((listed + 1))
      else
        echo "elab: unknown value reaches a decision, not listed: $msg_code $place"
        unknown=$((unknown + 1))
        status=1
      fi
      ;;
    "Note: ["*"] "* | "Warning: ["*"] "*)
      ;;
    *)
      echo "elab: line not read: $line"
      status=1
      ;;
  esac
done < "$output"

if [ $ran -eq 0 ]; then
  echo "elab: no gatesyn version line, the check did not run"
  status=1
fi
echo "elab: $unknown unknown-value warnings not listed, $listed listed"
exit $status
