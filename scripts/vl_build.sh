#!/usr/bin/env bash
# Build a Verilator simulation model: vl_build.sh OUT_DIR VERILATOR_ARGS...
# Always exits 0. OUT_DIR/build.status holds the exit code, so a failed
# build is reported by each test that needs the model.
out=$1
shift
mkdir -p "$out"
rm -rf "$out/obj" "$out/build.status"
log=$out/build.log
: >"$log"
TIMEFORMAT="%0R %0U %0S verilate $out"

# Verilate
# Warnings do not stop a simulation build, because make lint is the warning
# gate. The C++ files are not grouped, so that a one-line RTL change
# recompiles only the files it touches and the rest comes from ccache.
{ time verilator --cc --exe --main --timing --assert \
  --x-assign unique --x-initial unique -Wno-fatal --output-groups 0 \
  --Mdir "$out/obj" -o sim "$@" >>"$log" 2>&1; } 2>>"${TIME_LOG:-/dev/null}"
status=$?

# Compile
# The C++ make runs under the caller's make, so its compiles share the
# caller's job slots. Run by hand, it compiles one file at a time. The
# largest file is started first, because it finishes last.
if [ "$status" -eq 0 ]; then
  makefile=$(basename "$(ls "$out"/obj/V*_classes.mk)" _classes.mk).mk
  goals=(default)
  if grep -q '^VM_PARALLEL_BUILDS = 1' "$out"/obj/*_classes.mk; then
    largest=$(cd "$out/obj" && ls -S V*.cpp | head -n 1)
    goals=("${largest%.cpp}.o" default)
  fi
  TIMEFORMAT="%0R %0U %0S compile $out"
  { time make -C "$out/obj" -f "$makefile" "${goals[@]}" \
    OPT_FAST="${OPT:--O2}" OPT_GLOBAL="${OPT:--O2}" OPT_SLOW="${OPT_SLOW:--O0}" \
    >>"$log" 2>&1; } 2>>"${TIME_LOG:-/dev/null}"
  status=$?
fi

echo "$status" >"$out/build.status"
touch "$out/build.done"
