#!/usr/bin/env bash
# Verilator with line, branch and cover point counters, for the coverage run
set -euo pipefail

real=${COVERAGE_VERILATOR:-verilator}
data=${COVERAGE_DATA:?COVERAGE_DATA must name the folder of the coverage data}

# Lint runs pass through unchanged
binary=0
for arg in "$@"; do
  [ "$arg" = --binary ] && binary=1
done
if [ "$binary" = 0 ]; then
  exec $real "$@"
fi

# Model folder, executable and top module
args=("$@")
mdir=obj_dir
exe=
top=
for ((i = 0; i < ${#args[@]} - 1; i++)); do
  case ${args[i]} in
    -Mdir | --Mdir) mdir=${args[i + 1]} ;;
    -o | --o) exe=${args[i + 1]} ;;
    -top-module | --top-module | -top | --top) top=${args[i + 1]} ;;
  esac
done
[ -n "$exe" ] || exe=V$top
case $exe in
  /*) ;;
  *) exe=$mdir/$exe ;;
esac

# The C++ is built without optimization, because most models run for seconds and the optimized
# build of the detector's top level alone takes minutes on two cores. The decoder's two-core top
# level is the exception: its throughput and pace tests simulate over 140,000 cycles each, and
# with the model's hot code at -O1 they take a quarter of the CPU time that they take at -O0.
fast=-O0
if [ "$top" = tb_lsd_ldpc ] && [[ " $* " == *" -GNUM_CORES=2 "* ]]; then
  fast=-O1
fi

# Assertions stay on, so the same runs give the test results. The branch counters split the
# decoder shifter's generated stages into separate blocks, which Verilator then reports as a
# circular array (UNOPTFLAT). That warning is about simulation speed only, and the normal builds
# still lint with it.
$real --coverage-line --coverage-user --assert -Wno-UNOPTFLAT \
  -MAKEFLAGS "OPT_FAST=$fast OPT_SLOW=-O0 OPT_GLOBAL=-O0" "$@"

# Each run of the model writes its own data file. The executable becomes a script that names
# the file, so the test recipes run unchanged. When make found nothing to relink, the script
# from the last build is still in place.
if [ "$(head -c 4 "$exe" | od -An -c | tr -d ' ')" = '177ELF' ]; then
  mv -f "$exe" "$exe.model"
  label=$(echo "$mdir" | sed 's:^\./::; s:^build/::; s:/:_:g')
  model=$(cd "$(dirname "$exe")" && pwd)/$(basename "$exe").model
  cat >"$exe" <<SCRIPT
#!/usr/bin/env bash
exec "$model" "\$@" "+verilator+coverage+file+$data/$label.\$\$.\$(date +%s%N).dat"
SCRIPT
  chmod +x "$exe"
fi
