# Verilator build settings, sourced from the root of the tree being built

# Use every core unless YSMT_JOBS is set
export YSMT_JOBS=${YSMT_JOBS:-$(nproc)}

# Compile unit models at -O1 in small files, so that a mutant's model takes the
# files it does not change from the cache. At -O1 the C++ takes about 1.5 times
# as long as at -O0, and the rename cluster test runs eight times faster.
export YSMT_UNIT_OPT=${YSMT_UNIT_OPT:--O1}
export YSMT_UNIT_SPLIT=${YSMT_UNIT_SPLIT:---output-groups 0 --output-split 5000 --output-split-cfuncs 5000}

# Cache the compiled C++, in the cache of the original tree for a mutant's copy
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache} CCACHE_BASEDIR=$PWD CCACHE_NOHASHDIR=1
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-4G}
  # Verilator writes its headers just before make reads them, so their age says nothing
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Instrument lines, branches and cover points when YSMT_COVERAGE is 1
export YSMT_COVERAGE=${YSMT_COVERAGE:-0} YSMT_COVERAGE_FLAGS=
if [ "$YSMT_COVERAGE" = 1 ]; then
  YSMT_COVERAGE_FLAGS="--coverage-line --coverage-user dv/coverage/coverage.vlt"
  export YSMT_COVERAGE_DATA=${YSMT_COVERAGE_DATA:-$PWD/build/coverage/data}
  mkdir -p "$YSMT_COVERAGE_DATA"
fi

# Name the coverage data file of one run, and fail a run that left none
coverage_file() {
  if [ "$YSMT_COVERAGE" = 1 ]; then echo "+verilator+coverage+file+$YSMT_COVERAGE_DATA/$1.dat"; fi
}
coverage_written() {
  [ "$YSMT_COVERAGE" != 1 ] || [ -s "$YSMT_COVERAGE_DATA/$1.dat" ] || { echo "coverage data $1.dat missing" && return 1; }
}

# Build every testbench so that the state without a reset takes its value at run time
export YSMT_RANDOM_INIT_FLAGS="--x-initial unique --x-assign unique"

# Start a run from random initial state, on a seed taken from the CRC of the
# test name so that a rerun of the test starts from the same state. Seed 0
# would make Verilator pick a seed of its own.
random_init() {
  local crc
  crc=$(printf %s "$1" | cksum | cut -d' ' -f1)
  echo "+verilator+rand+reset+2 +verilator+seed+$((crc % 2147483646 + 1))"
}

# Name the seed that a run of these options takes, the last one given
random_seed() {
  local options="$*"
  options=${options##*+verilator+seed+}
  echo "${options%% *}"
}
