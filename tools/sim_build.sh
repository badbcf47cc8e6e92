#!/bin/bash
# Compile one testbench in Poppy without running it
# usage: sim_build.sh TOP FILELIST [FILELIST...]
set -u
top=$1
shift
args=()
for word in "$@"; do
  case $word in
    +*) ;;
    *) args+=(-f "$word") ;;
  esac
done
exec poppy sim --lint-only "${args[@]}" --top "$top"
