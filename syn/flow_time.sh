#!/usr/bin/env bash
# ============================================================================
# flow_time.sh
# Total run time and peak memory of flow logs
# ============================================================================
set -euo pipefail

# Each flow step closes its log with one line from GNU time
grep -h "^Elapsed time" "$@" |
  sed -E 's/^Elapsed time: ([0-9:.]+).*Peak memory: ([0-9]+)KB.*/\1 \2/' |
  awk '{
         n = split($1, part, ":"); t = 0
         for (i = 1; i <= n; i++) t = t * 60 + part[i]
         sum += t
         if ($2 > peak) peak = $2
       }
       END {
         if (NR == 0) exit 1
         printf "%d s  peak %d MB\n", sum, peak / 1024
       }'
