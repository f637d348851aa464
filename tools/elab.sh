#!/bin/sh
# Elaboration check by gatesyn lint: the first word names the run record, the rest go to lint.
# Beyond the rules that lint refuses, a read that can pass the end of a vector (SV-276) fails,
# since simulation gives x there and the netlist any value.
record=$1
shift
mkdir -p "$(dirname "$record")"
rm -f "$record"

gatesyn --run-record "$record" lint "$@"
status=$?
if [ "$status" -ne 0 ]; then
  exit "$status"
fi

# WARNINGS OF THE RECORD
python3 - "$record" <<'PYTHON'
import json
import sys

try:
    with open(sys.argv[1]) as handle:
        record = json.load(handle)
    end = record["end"]
    by_code = record["counts"]["warnings_by_code"]
except (OSError, ValueError, KeyError, TypeError) as error:
    print(f"elaboration check: no usable run record ({error!r})")
    sys.exit(1)
if end != "pass":
    print(f"elaboration check: the run ended with {end}")
    sys.exit(1)
past_end = by_code.get("SV-276", 0)
if past_end:
    print(f"elaboration check: {past_end} read(s) can pass the end of a vector (SV-276)")
    sys.exit(1)
PYTHON
