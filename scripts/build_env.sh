#!/usr/bin/env bash
# Shared settings of the Verilator builds
#
# Sourced by the build scripts from the root of the tree they build. A tree
# copied by scripts/mutants.sh keeps the cache folder of the tree it came from.

# Parallel jobs, every core unless YSMT_JOBS is set
if [ -z "${YSMT_JOBS:-}" ]; then
  YSMT_JOBS=$(nproc 2>/dev/null || echo 2)
fi
export YSMT_JOBS

# Unit models build without optimization, because at -Os their C++ takes
# about four times longer to compile
export YSMT_UNIT_OPT=${YSMT_UNIT_OPT:--O0}

# Unit models are written in small C++ files, each compiled on its own. A
# model whose RTL differs in one module, as a mutant's does, then takes most of
# its objects from the compiler cache.
export YSMT_UNIT_SPLIT=${YSMT_UNIT_SPLIT:---output-groups 0 --output-split 5000 --output-split-cfuncs 5000}

# Compiler cache for the C++ that Verilator writes, when ccache is installed
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
  # Verilator writes its headers just before make reads them, so their age says nothing
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-4G}
fi

# Coverage instrumentation of line, branch and cover points, when YSMT_COVERAGE is 1
export YSMT_COVERAGE=${YSMT_COVERAGE:-0}
YSMT_COVERAGE_FLAGS=
if [ "$YSMT_COVERAGE" = 1 ]; then
  YSMT_COVERAGE_FLAGS="--coverage-line --coverage-user dv/coverage/coverage.vlt"
  export YSMT_COVERAGE_DATA=${YSMT_COVERAGE_DATA:-$PWD/build/coverage/data}
  mkdir -p "$YSMT_COVERAGE_DATA"
fi
export YSMT_COVERAGE_FLAGS

# Plusarg that names the coverage data file of one run
coverage_file() {
  if [ "$YSMT_COVERAGE" = 1 ]; then
    echo "+verilator+coverage+file+$YSMT_COVERAGE_DATA/$1.dat"
  fi
}

# Fail a run whose coverage data file is missing
coverage_written() {
  if [ "$YSMT_COVERAGE" = 1 ] && [ ! -s "$YSMT_COVERAGE_DATA/$1.dat" ]; then
    echo "coverage data $1.dat missing"
    return 1
  fi
  return 0
}
