#!/bin/sh
set -u
case_dir=
for arg in "$@"; do
  case $arg in
    +case=*) case_dir=${arg#+case=} ;;
  esac
done

# Cases run side by side, so each one writes its coverage into its own folder.
exec "$COV_TB_BINARY" "$@" +verilator+coverage+file+"$case_dir/coverage.dat"
