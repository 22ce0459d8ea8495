#!/usr/bin/env bash
# Build a Verilator simulation model: vl_build.sh OUT_DIR VERILATOR_ARGS...
# Always exits 0. OUT_DIR/build.status holds the Verilator exit code, so a
# failed build is reported by each test that needs the model.
out=$1
shift
mkdir -p "$out"
rm -rf "$out/obj" "$out/build.status"

# C++ optimization for the model, e.g. -O0 where the compile outlasts the run
optimize=()
if [ -n "${OPT:-}" ]; then
  optimize=(-MAKEFLAGS "OPT_FAST=$OPT OPT_SLOW=$OPT OPT_GLOBAL=$OPT")
fi

# Warnings do not stop a simulation build, because make lint is the warning
# gate. The C++ files are not grouped, so that a one-line RTL change
# recompiles only the files it touches and the rest comes from ccache.
MAKEFLAGS= verilator --binary --timing --assert \
  --x-assign unique --x-initial unique -Wno-fatal --output-groups 0 \
  --build-jobs "${BUILD_JOBS:-1}" --Mdir "$out/obj" -o sim "${optimize[@]}" \
  "$@" >"$out/build.log" 2>&1
echo $? >"$out/build.status"
touch "$out/build.done"
