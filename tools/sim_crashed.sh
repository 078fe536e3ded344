#!/usr/bin/env bash
# Simulator crash check: exit 0 when the log shows that the simulator itself failed
set -euo pipefail
grep -q -E '^poppy: internal fault' "$1"
