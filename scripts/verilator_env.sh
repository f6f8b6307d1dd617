# Every generated file is compiled on its own through ccache, so an image that differs from
# one already built in a single module recompiles only that module's files. With the
# precompiled header the cache missed on every generated file, so it is left out, and the
# two header files that the build would still make (about 9 s of CPU time each) are left
# empty. Without it the prototype of the DPI import of exit() must follow <cstdlib>, and the
# testbench classes must be complete in the main file, so <cstdlib> and the symbol table
# header are included first in every file of the model.
#
# Verilator's own runtime files (verilated.cpp and five more) are compiled without those two
# headers, so they no longer depend on the image and every image after the first at the same
# optimization takes them from the cache. With the headers they took 24.9 s of CPU time
# in every image build of the full top-level image, and without them 13.0 s once.
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=$root
export CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

# Every image carries line and branch coverage, and the top-level image also carries the
# cover statements of dv/tb/tb_cover.sv, so the test runs give the coverage report. The
# top-level image is compiled at -O1, because its tests run about eight times slower at -O0,
# and -Os took more CPU time to compile without running faster. The unit tests run for
# seconds, so their images are compiled at -O0.
#
# The unit testbenches call their checks from many places, and Verilator inlines every call
# with its loops unrolled, which made the tb_rob image 267 MB of C++ and took Verilator 134 s
# of CPU time. With loops of more than four passes kept as loops it is 31 MB and 16 s, and
# its run takes 45 s instead of 27 s, so every unit image keeps such loops.
#
# The top-level image keeps them too. The full one is then 83 MB of C++ instead of 181 MB,
# Verilator takes 36 s instead of 65 s and gcc 571 s instead of 955 s (the image of
# scripts/run_tests.sh, built alone from an empty cache), while t1_two and flip_campaign run
# the same checks in 5% more CPU time. A planted fault costs a Verilator run, so the 15
# top-level rows gain too.
#
# The model headers alone cost gcc about 3 s in every generated file, so files are split at
# 100,000 statements instead of 20,000, with functions still split at 20,000. That took the
# full image from 94 files to 63 and gcc from 571 s to 395 s. The planted fault m10 of
# wb_dispatch still recompiled two files, one of them larger, and cost 59 s of Verilator and
# gcc time against 101 s before both changes (scripts/mutants.sh one).
verilate() {
  local opt=-O0 cache= top= dir= arg extra=()
  [[ $1 == tb ]] && opt=-O1 extra=(dv/tb/tb_cover.sv)
  command -v ccache >/dev/null && cache=ccache
  shift
  for arg in "$@"; do
    [[ $top == next ]] && top=$arg
    [[ $dir == next ]] && dir=$arg
    [[ $arg == --top-module ]] && top=next
    [[ $arg == -Mdir ]] && dir=next
  done
  verilator --main --exe --timing --assert -Wno-fatal --x-initial unique -j 2 \
    --coverage-line --coverage-user --output-groups 0 --unroll-count 4 \
    --output-split 100000 --output-split-cfuncs 20000 \
    -CFLAGS "-include cstdlib -include V${top}__Syms.h" "$@" "${extra[@]}" || return

  # The body of the top-level tests becomes one coroutine of over 100,000 lines, whose file
  # takes gcc more than four minutes of CPU time at -O1 and under one minute at -O0. It waits
  # on clock edges for most of a run, so a file with a coroutine over 10,000 lines is
  # compiled at -O0.
  {
    echo "OPT_FAST = $opt"
    echo "OPT_GLOBAL = $opt"
    echo "OBJCACHE = $cache"
    echo "VK_PCH_I_FAST ="
    echo "VK_PCH_I_SLOW ="
    printf 'V%s__pch.h.fast.gch V%s__pch.h.slow.gch:\n\ttouch $@\n' "$top" "$top"
    printf '$(VK_GLOBAL_OBJS): VM_USER_CFLAGS := $(filter-out -include cstdlib V%s__Syms.h,$(VM_USER_CFLAGS))\n' "$top"
    awk '/^VlCoroutine .*\{$/ { start = FNR }
      /^}$/ && start { if (FNR - start > 10000) long[FILENAME] = 1; start = 0 }
      END { for (name in long) { sub(/.*\//, "", name); sub(/\.cpp$/, ".o", name); print name ": OPT_FAST = -O0" } }' \
      "$dir"/*.cpp
  } >"$dir/opt.mk"
  make -C "$dir" -f "V$top.mk" -f opt.mk -j 2 "V$top"
}

# A run is limited to 600 s of CPU time rather than of wall time, because on a loaded machine
# a passing run can take several times longer. A run that stops making progress is ended by
# the testbench's cycle watchdog, and the one-hour wall-clock limit only catches a run that
# stops using the processor. The limits end a run with 124, 137 or 152, never a pass.
limited() {
  (
    ulimit -c 0
    ulimit -S -t 600
    ulimit -H -t 660
    exec timeout 3600 "$@"
  )
}
