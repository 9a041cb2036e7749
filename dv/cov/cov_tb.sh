#!/bin/sh
set -u
case_dir=
for arg in "$@"; do
  case $arg in
    +case=*) case_dir=${arg#+case=} ;;
  esac
done

# Cases run side by side, so each one writes its coverage into its own folder. The data of an
# earlier run is removed first, so that a run that stops early leaves none behind.
rm -f "$case_dir/coverage.dat"
exec "$COV_TB_BINARY" "$@" +verilator+coverage+file+"$case_dir/coverage.dat"
