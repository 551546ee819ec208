#!/bin/bash
set -u
real=${OOE_COVERAGE_VERILATOR:?names the real verilator}

# only simulator builds are instrumented
case " $* " in
  *" --binary "*) ;;
  *) exec "$real" "$@" ;;
esac

# COVER POINTS
# Builds that do not list the cover modules get them here, so every instrumented
# simulator records the test plan's cover points. Builds run from the repository root.
covers=
case " $* " in
  *" dv/coverage/cover.f "*) ;;
  *)
    if [ ! -f dv/coverage/cover.f ]; then
      echo "coverage: dv/coverage/cover.f not found from $(pwd)" >&2
      exit 1
    fi
    covers="-f dv/coverage/cover.f"
    ;;
esac

# C++ OPTIMIZATION
# Issue-queue testbench builds get -O0 in OPT_FAST, OPT_SLOW and CFLAGS. Its make target
# already asks for -O0, and the wrapper keeps it for coverage whatever the target passes,
# because the counters in the unrolled row loops doubled gcc's time at -O2 (338 s against 171 s).
optimize=
for ((i = 0; i < $# - 1; i++)); do
  arg=${*:i+1:1}
  next=${*:i+2:1}
  case $arg in
    --top-module | -top-module | --top)
      case $next in
        ooe_issue_queue_tb) optimize="-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -CFLAGS -O0" ;;
      esac
      ;;
  esac
done

# COVERAGE BUILD
"$real" "$@" ${OOE_COVERAGE_VFLAGS:-} $covers $optimize || exit $?

# SIMULATOR PATH
mdir=obj_dir
out=
top=
args=("$@")
for ((i = 0; i < ${#args[@]} - 1; i++)); do
  case ${args[i]} in
    -Mdir | --Mdir) mdir=${args[i + 1]} ;;
    -o) out=${args[i + 1]} ;;
    --top-module | -top-module | --top) top=${args[i + 1]} ;;
  esac
done
if [ -z "$out" ]; then
  out=V$top
fi
case $out in
  /*) binary=$out ;;
  *) binary=$mdir/$out ;;
esac
if [ ! -x "$binary" ]; then
  echo "coverage: no simulator at $binary after the build" >&2
  exit 1
fi

# RUN SCRIPT
# The simulator moves to <name>.cov behind a script of the old name, so every run writes its
# own data file in $OOE_COVERAGE_DATA while the test targets call it exactly as before.
mv -f "$binary" "$binary.cov"
cat > "$binary" <<SCRIPT
#!/bin/sh
folder=\${OOE_COVERAGE_DATA:?names the coverage data folder}
name=$(basename "$binary")
for arg in "\$@"; do
  case \$arg in
    +commit_log=*) name=\$(basename "\$(dirname "\${arg#+commit_log=}")") ;;
  esac
done
mkdir -p "\$folder"
data=\$(mktemp "\$folder/run_\${name}_XXXXXX.dat") || exit 1
exec "$(cd "$(dirname "$binary")" && pwd)/$(basename "$binary").cov" "\$@" "+verilator+coverage+file+\$data"
SCRIPT
chmod +x "$binary"
