#!/usr/bin/env bash
# cpu_time.sh FILE COMMAND...
# Runs the command and appends its user, system and wall seconds, children included, to FILE as one
# line.
# The command's own output and exit code pass through unchanged.
set -u
file=$1
shift
mkdir -p "$(dirname "$file")"
TIMEFORMAT='%U %S %R'
exec 3>&2
{ time "$@" 2>&3 3>&-; } 2>>"$file"
