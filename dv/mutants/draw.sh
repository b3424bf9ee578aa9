#!/usr/bin/env bash
# Draw mutant lines from the unit RTL
set -euo pipefail
cd "$(dirname "$0")/../.."

# Count, seed, and the control lines among them (half by default)
count=${1:-30}
seed=${2:-aedicule-first-draw}
half=${3:-$((count / 2))}

# List lines that an operator of the fixed list can change
candidates() {
  grep -nH -E "(==|!=|&&|\|\||>=| < | > |\+ 1|1'b[01])" rtl/afa_*.sv |
    grep -v -E '^rtl/afa_(pkg|top)\.sv:' |
    grep -v -E '^[^:]+:[0-9]+:\s*(//|localparam|parameter|typedef|input|output)' || true
}

# Split them into control and datapath lines
control=$(candidates | grep -E "if \(|state|valid|ready|grant|select|full|empty|_ok|hold|case" || true)
datapath=$(candidates | grep -v -E "if \(|state|valid|ready|grant|select|full|empty|_ok|hold|case" || true)

# Draw each half reproducibly from the named seed
{
  shuf -n "$half" --random-source=<(yes "$seed") <<< "$control" | sed 's/^/control\t/'
  shuf -n "$((count - half))" --random-source=<(yes "$seed") <<< "$datapath" | sed 's/^/datapath\t/'
} | python3 dv/mutants/mutate.py "$seed" >> dv/mutants/mutants.tsv
echo "draw: $(wc -l < dv/mutants/mutants.tsv) rows in dv/mutants/mutants.tsv"
