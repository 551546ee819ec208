#!/bin/bash
set -u
real=${OOE_COVERAGE_VERILATOR:?names the real verilator}

# only simulator builds are instrumented
case " $* " in
  *" --binary "*) ;;
  *) exec "$real" "$@" ;;
esac

# COVERAGE BUILD
"$real" "$@" ${OOE_COVERAGE_VFLAGS:-} || exit $?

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
