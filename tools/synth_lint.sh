#!/usr/bin/env bash
set -euo pipefail

record=$(mktemp)
trap 'rm -f "$record"' EXIT

status=0
gatesyn --run-record "$record" lint "$@" || status=$?
if [ "$status" -ne 0 ]; then
  exit "$status"
fi

# gatesyn only warns of a read that can pass the end of an array (SV-276), and its log shows at
# most 20 warnings of one code, so the count is taken from the run record
warnings=$(python3 - "$record" "$status" <<'EOF'
import json
import sys

record = json.load(open(sys.argv[1]))
if record.get("exit_code") != int(sys.argv[2]) or record.get("end") != "pass":
    sys.exit("the run record does not match the run")
print(record["counts"]["warnings_by_code"].get("SV-276", 0))
EOF
) || {
  echo "synth_lint: no usable run record"
  exit 1
}

if [ "$warnings" -ne 0 ]; then
  echo "synth_lint: $warnings warnings of a read that can pass the end of an array (SV-276);" \
    "the findings of gatesyn ref list them all"
  exit 1
fi
