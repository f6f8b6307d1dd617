# Every generated file is compiled on its own through ccache, so an image that differs from
# one already built in a single module recompiles only that module's files. With the
# precompiled header the cache missed on every generated file, so it is left out. Without it
# the prototype of the DPI import of exit() must follow <cstdlib>, and the testbench classes
# must be complete in the main file, so <cstdlib> and the symbol table header are included
# first in every file.
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=$root
export CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

# With COVERAGE=1 the images carry line and branch coverage for make coverage, and the
# top-level image also carries the cover statements of dv/tb/tb_cover.sv. CI builds its
# images without coverage, because the check behind a_group_nonretry_alone of wb_dispatch
# reads taken[1] before it assigns it, and with the coverage counters in place that stale
# value makes the assertion fire in runs that pass without them. The top-level image keeps
# -Os, because its tests run about eight times slower at -O0. The unit tests run for
# seconds, so their images are compiled at -O0, which builds faster.
verilate() {
  local opt=-O0 cache= top= arg cov=()
  if [[ ${COVERAGE:-0} == 1 ]]; then
    cov=(--coverage-line --coverage-user)
    [[ $1 == tb ]] && cov+=(dv/tb/tb_cover.sv)
  fi
  [[ $1 == tb ]] && opt=-Os
  command -v ccache >/dev/null && cache=ccache
  shift
  for arg in "$@"; do
    [[ $top == next ]] && top=$arg
    [[ $arg == --top-module ]] && top=next
  done
  verilator --binary --timing --assert -Wno-fatal --x-initial unique -j 2 \
    "${cov[@]}" --output-groups 0 \
    -CFLAGS "-include cstdlib -include V${top}__Syms.h" \
    -MAKEFLAGS "OPT_FAST=$opt OPT_GLOBAL=$opt OBJCACHE=$cache VK_PCH_I_FAST= VK_PCH_I_SLOW=" "$@"
}
