Microarchitecture
=================

Wabash-SMT renames up to four micro-ops a cycle from one of two decode
queues onto shared physical register files, holds them in a shared reorder
buffer and four schedulers, and issues up to eight a cycle to the execution
cluster. Register data lives in the cluster. The engine moves tags, sequence
numbers and status only.

Retirement has two commit points per thread. Retire writes the committed map
and pushes the previous mapping into a shadow queue. The hardening point,
twelve cycles later, frees the previous mapping and releases the stores. An
error reported inside those twelve cycles rolls the thread back by walking
the shadow queue in reverse.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Contents
   * - ``wb_dispatch``
     - Thread select, group formation, intra-group dependency check, caps,
       starvation guard, queue steering, the D0/D1 and D1/D2 pipeline
       registers and the D2 writes into the reorder buffer and schedulers.
   * - ``wb_rat``
     - Speculative integer and FP maps per thread, 4-wide read with
       intra-group bypass, checkpoints and their allocation, the register
       ready table with its poison vectors.
   * - ``wb_freelist``
     - Free-register vectors and the pre-selected allocation queue, in-flight
       and checkpoint allocation masks, committed maps, one shadow queue per
       domain.
   * - ``wb_rob``
     - Reorder buffer of 48 rows of four, free-row pool, per-thread row
       lists, completion status, head-row read, the PC array and the walk
       read port.
   * - ``wb_iq_int``
     - Two age-ordered integer queues and their four issue ports.
   * - ``wb_iq_mem``
     - Memory scheduler, two ports, split store-address and store-data
       issue.
   * - ``wb_iq_fp``
     - FP scheduler, two pipes.
   * - ``wb_replay``
     - Load shadows, poison broadcast, replay backoff, single-micro-op retry.
   * - ``wb_recover``
     - Sequencing of branch repair, flushes, exceptions, interrupts and
       rollback, the kill bundles and the walk arbitration.
   * - ``wb_commit``
     - Retire, hardening point, execute-at-head state, trap hand-off, store
       release, retire trace, committed FP flags.
   * - ``wb_ras``
     - APB4 registers, caps, syndrome log and event counters.

Build options and sizes are package constants in ``wb_pkg``, selected by
macros in the file lists (``rtl/wb_full.f`` and its siblings).

Identifiers
-----------

A physical tag is ``{fp, index}``. Integer and FP registers are numbered
separately. Thread *t*'s committed map starts with architectural register
*i* mapped to index ``32*t + i`` in each domain, so the free pool starts at
index ``32 * NUM_THREADS``. Integer ``x0`` is never renamed, and its register
is never allocated or written.

A micro-op is named by its thread, its ROB index (``{row, lane}``) and its
sequence number. The sequence number is 10 bits per thread and equals the
thread's row counter times four plus the lane. Age is a wrapped compare
(``seq_older`` in ``wb_pkg``). A kill names the first killed sequence number
and covers every micro-op of the thread that is not older than it
(``seq_killed``).

Rename pipeline
---------------

Rename has three stages. A group is up to four micro-ops of one thread.

D0
  ``wb_dispatch`` picks a thread, forms the group from the head lanes of
  that thread's decode queue, compares each source and destination with the
  destinations of earlier lanes, steers each lane to a scheduler and checks
  resources. ``o_dec_ready`` is a prefix of the lanes taken. The group is
  registered into D1.

D1
  ``wb_dispatch`` drives ``o_d1_*``, already masked by the kill of the
  group's thread. In the same cycle ``wb_rob`` hands out the row at
  ``o_alloc_row`` with sequence base ``o_alloc_seq[tid]`` (``i_alloc``),
  ``wb_freelist`` hands out one new tag per requesting lane
  (``o_new_tag``), and ``wb_rat`` reads sources and previous mappings,
  applies the intra-group bypass, writes the last writer of each
  architectural register, and saves a checkpoint when the group holds a
  branch and a checkpoint is free. The renamed group is registered into D2.

D2
  ``wb_dispatch`` writes the row into ``wb_rob`` and each issuing lane into
  its scheduler. A lane with ``no_issue`` set (class ``CL_NOP``, a decode
  exception, or an FP micro-op in a build without FP) is written into the
  reorder buffer as done and goes to no scheduler.

Resource checks in D0 count what D1 and D2 already hold. ``wb_freelist``
``o_avail`` and ``wb_rob`` ``o_free_rows`` already subtract the allocation of
the current D1 group, so D0 compares its needs against them directly. The
scheduler free counts are the registered counts of the current cycle, so D0
subtracts the lanes of its thread's groups in D1 and D2 for each queue.

Wakeups reach D1 and D2 so that no wakeup is lost between the table read
and the scheduler write. ``wb_rat`` returns ready bits that include the
wakeups of the D1 cycle. A scheduler compares the sources of every lane it
writes in D2 with the wakeups of the D2 cycle. The ready table records a
wakeup at the end of its cycle and clears a tag's ready bit at the end of
the D1 cycle that allocates it.

Internal interfaces
-------------------

Every internal signal is valid in the cycle it is driven unless a latency is
given. Commands from ``wb_recover`` are registered and take effect at the end
of the cycle in which they are seen.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Signal
     - From, to
     - Meaning
   * - ``kill[t]`` (``ikill_t``)
     - recover, all
     - Kill every micro-op of thread *t* not older than ``seq`` in this
       cycle, in every stage, including D0 to D2 (which hold only younger
       micro-ops). Reports of this cycle for killed micro-ops are dropped.
       ``keep_rows`` keeps the killed rows with the thread until a walk has
       read them.
   * - ``rename_block[t]``
     - recover, dispatch
     - Thread *t* may not be picked in D0.
   * - ``retire_block[t]``
     - recover, commit
     - Thread *t* may not retire.
   * - ``ckpt_alloc``
     - rat, freelist
     - In D1, checkpoint ``id`` of thread ``tid`` is saved for the branch
       in ``lane``. Its allocation mask starts with the new tags of the
       lanes after the branch.
   * - ``ckpt_valid``, ``ckpt_seq``
     - rat, recover
     - Live checkpoints and the sequence number of each one's branch.
   * - ``ckpt_restore``
     - recover, rat and freelist
     - Copy checkpoint ``id`` into the speculative maps of ``tid`` and free
       its allocation mask. The checkpoint itself is freed by ``ckpt_free``
       in the same cycle.
   * - ``ckpt_free[t]``
     - recover, rat and freelist
     - Deallocate these checkpoints without freeing registers.
   * - ``copy_commit[t]``
     - recover, rat
     - Copy the committed maps ``cmap[t]`` into the speculative maps.
   * - ``inflight_release[t]``
     - recover, freelist
     - Free every register in thread *t*'s in-flight mask and clear all its
       checkpoint masks.
   * - ``walk_req``, ``walk_req_tid``
     - recover, rob
     - Read one row of the thread's killed-but-kept rows, youngest first.
   * - ``walk_valid``, ``walk_lane[4]``
     - rob, rat and freelist
     - One walked row, lane 0 oldest. The map takes ``prev_tag`` for each
       valid lane, youngest lane last written first, so the oldest lane's
       previous mapping wins. The free list frees each ``new_tag``.
   * - ``walk_pending[t]``
     - rob, recover
     - Thread *t* still has killed rows to walk.
   * - ``head[t]``, ``head_row[t]``
     - rob, commit
     - The oldest row of each thread, only its live, unretired lanes valid.
   * - ``retire_*``
     - commit, rob
     - Lanes of the head row of ``retire_tid`` retired this cycle. A row is
       freed when its last live lane retires.
   * - ``pc_rd_row``, ``pc_rd``
     - commit, rob
     - The PCs of a row, one cycle after the address.
   * - ``retire_map[4]``
     - commit, freelist
     - One lane per retired micro-op with a destination: committed map
       write and shadow push.
   * - ``shadow_room[d]``
     - freelist, commit
     - Free shadow entries in domain *d* after this cycle's pops.
   * - ``harden_seq[t]``
     - commit, freelist
     - The hardening point H. Every micro-op at or older than H has hardened.
   * - ``head_seq[t]``, ``window_empty[t]``
     - commit, schedulers
     - Execute-at-head gating: the oldest unretired sequence number of the
       thread and H equal to R.
   * - ``flush_req[t]``
     - commit, recover
     - Flush thread *t* from ``flush_seq`` for an exception or interrupt.
   * - ``wake[11]`` (``wake_t``)
     - schedulers and cluster, rat and schedulers
     - A wakeup in cycle *w* lets a dependent be selected in *w*+1 and so
       execute in *w*+3. Slots are named ``W_*`` in ``wb_pkg``.
   * - ``err[n]`` (``err_rpt_t``)
     - units, ras and recover
     - Parity error found in an array this cycle.
