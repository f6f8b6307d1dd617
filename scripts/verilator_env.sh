# Every generated file is compiled on its own through ccache, so an image that differs from
# one already built in a single module recompiles only that module's files. The precompiled
# headers go through the cache too, and -fpch-preprocess lets the cache hash them, so a
# planted fault that leaves the headers alone takes both .gch files and every unchanged
# object from the cache (71 of 73 for m10 of wb_dispatch). Without them the headers cost gcc
# about 3 s in every generated file, and the full top-level image compiled in 395 s of CPU
# time against 321 s with them. The testbench's own tb_dpi.cpp takes no precompiled header,
# so it keeps <cstdlib> and the symbol table header included first, which the DPI import of
# exit() and the testbench classes need. Verilator's own runtime files no longer see the
# image's headers, so every image after the first at the same optimization level takes them
# from the cache. With the headers forced into them they cost 24.9 s of CPU time in every
# full top-level image, and 13.0 s once without.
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
# The top-level image keeps loops of more than 16 passes. Its full image is then 92 MB of C++
# instead of 181 MB, and with the changes below Verilator took 53 s instead of 65 s and gcc
# 346 s instead of 955 s of CPU time. The reduced image took Verilator 31 s instead of 37 s
# and gcc 218 s instead of 406 s. Both ran the same checks and reached the same coverage
# points. Run side by side, because the load of the machine moved CPU times by up to 15%,
# rand_mix and mem_rand of the reduced image took 5% and 8% less CPU time than with every
# loop unrolled, and rand_mix and t1_two of the full image 4% and 6% less than with loops of
# more than four passes kept, which had made the reduced runs 9% to 20% slower.
#
# Files are split at 100,000 statements instead of 20,000, with functions still split at
# 20,000. With loops of more than four passes kept, that took the full image from 94 files to
# 63 and gcc from 571 s to 395 s. With all of these, the planted fault m10 of wb_dispatch
# still recompiled two files and took 61 s of Verilator and gcc time against 101 s before
# (scripts/mutants.sh one), with the unmodified image in the cache. The reduced tb_rob image
# took 72 s instead of 95 s in all. The other figures are for an image built alone from an
# empty cache.
#
# Verilator's gate pass took 330 of its 359 s on tb_iq_fp and 80 of 107 s on tb_iq_mem, so the
# unit images are verilated without it (-fno-gate). tb_iq_fp then built in 175 s of CPU time
# instead of 324 s and tb_iq_mem in 213 s instead of 243 s, with the same C++ size and the
# same run time.
verilate() {
  local opt=-O0 unroll=4 cache= top= dir= arg extra=(-fno-gate)
  [[ $1 == tb ]] && opt=-O1 unroll=16 extra=(dv/tb/tb_cover.sv)
  command -v ccache >/dev/null && cache=ccache
  shift
  for arg in "$@"; do
    [[ $top == next ]] && top=$arg
    [[ $dir == next ]] && dir=$arg
    [[ $arg == --top-module ]] && top=next
    [[ $arg == -Mdir ]] && dir=next
  done
  verilator --main --exe --timing --assert -Wno-fatal --x-initial unique -j 2 \
    --coverage-line --coverage-user --output-groups 0 --unroll-count "$unroll" \
    --output-split 100000 --output-split-cfuncs 20000 \
    -CFLAGS -fpch-preprocess "$@" "${extra[@]}" || return

  # The body of the top-level tests becomes one coroutine of over 100,000 lines, whose file
  # takes gcc more than four minutes of CPU time at -O1 and under one minute at -O0. It waits
  # on clock edges for most of a run, so a file with a coroutine over 10,000 lines is
  # compiled at -O0, without the precompiled header, which gcc only takes at the same level.
  {
    echo "OPT_FAST = $opt"
    echo "OPT_GLOBAL = $opt"
    echo "OBJCACHE = $cache"
    printf '$(VK_USER_OBJS): VM_USER_CFLAGS += -include cstdlib -include V%s__Syms.h\n' "$top"
    awk '/^VlCoroutine .*\{$/ { start = FNR }
      /^}$/ && start { if (FNR - start > 10000) long[FILENAME] = 1; start = 0 }
      END { for (name in long) { sub(/.*\//, "", name); sub(/\.cpp$/, ".o", name)
        print name ": OPT_FAST = -O0"; print name ": VK_PCH_I_FAST =" } }' \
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
