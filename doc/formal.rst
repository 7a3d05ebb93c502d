Izmir-SPS formal proofs
=======================

We prove with SymbiYosys the properties that random simulation reaches
least reliably: order and loss in the shared FIFOs, ownership of the two
level-2 tile buffers, read IDs of the tile fetcher, the pending commit of
the register block, and the hand-over of block buffers in the scheduler. Each proof runs on the RTL as shipped, at small
parameters where the unit has them. ``make formal`` runs every proof and
then runs the same properties as concurrent assertions in the simulator.

Harnesses
---------

Each proof has a folder under ``formal/`` with a harness and its ``.sby``
file. The harness is either a wrapper that drives the unit or a checker
bound into it, so that it can read internal state. Inputs of the unit are
free, the first cycle is a reset, and every register starts from an
arbitrary value. Proofs use immediate assertions only, because the proof
front end does not take sequences.

* Data is followed with a watched word or tile. A free signal picks one
  item when it enters, the harness records it and counts what is ahead of
  it, and the item must leave exactly when that count reaches zero. Since
  any item may be picked, this covers every item.
* RAM contents are left free in the tree2, rdma and regs proofs, and the
  RAM FIFO of the scheduler keeps its real array. A stand-in
  of ``izs_ram_sp`` returns arbitrary read data, so no property there may
  rest on what a RAM holds.
* The tree2 buffer proof replaces the butterfly engine and the drain by
  stand-ins that keep only their start, busy, done and blocking behaviour,
  and the drain's count of passed upper bursts. Those contracts are proved
  on the real engines in separate tasks.
* Assumptions on neighbours are kept to what they promise in *Izmir-SPS
  interface specification* or what another proof here shows. tree2 assumes
  that the fetcher writes a half only while its free level is high, or an
  upper burst below ``t2_hi_limit``. The fetcher proof assumes that a free
  level or the limit falls only in the cycle after a tile closes, which the
  tree2 proof shows.

The simulation form of every property is in ``dv/checkers`` as
``izs_fifo_formal_chk.sv``, ``izs_tree2_formal_chk.sv``,
``izs_rdma_formal_chk.sv``, ``izs_regs_formal_chk.sv`` and
``izs_sched_formal_chk.sv``, bound to every instance of the unit. There the watched item becomes a shadow of all items,
and the assumptions of a proof become assertions on its neighbour. The
``formal_sva_*`` tests run these checkers on the unit testbenches.

Properties
----------

Engine ``pdr`` is ``abc pdr`` and proves a property for every depth. ``bmc``
is a bounded check from reset to the depth given (smtbmc with bitwuzla for
the fetcher, abc bmc3 for the scheduler), and ``cover`` (smtbmc with
yices) must reach every cover statement within its depth.

.. list-table:: FIFOs and register slice (``formal/fifo``)
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Meaning
     - Engine
   * - ``watch_order``, ``watch_inside``
     - every word leaves once, in order, unchanged
     - pdr
   * - ``level_bound``, ``level_step``
     - level never above the depth, and follows pushes and pops
     - pdr
   * - ``ready_unless_full``, ``valid_only_held``
     - ready exactly when not full, valid only when a word is held
     - pdr
   * - ``output_held``
     - a stalled output keeps its word
     - pdr
   * - ``latency_bound``
     - a held word waits at most ``LATENCY`` cycles for valid
     - pdr
   * - ``full_rate``
     - after ``FILL`` cycles with both ends offered, every such cycle pushes
       and pops
     - pdr

The tasks are ``izs_fifo`` at depths 2, 3 and 4 (``LATENCY`` 0, ``FILL``
2), ``izs_skid`` (0 and 2), and ``izs_fifo_ram`` at depths 4, 10 and 12
(1 and 6). ``izs_fifo_ram`` keeps eight words in its output buffer, so only
depths above 8 send words through the array, and an overrun of the output
buffer needs a depth of 12. With ``LATENCY`` 0 or ``FILL`` 5 the RAM FIFO
fails, so 1 and 6 are its bounds.

.. list-table:: tree2 tile buffers (``formal/tree2``)
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Meaning
     - Engine
   * - ``compute_not_filled``, ``write_not_computing``
     - no fill beat lands in the buffer under compute
     - pdr
   * - ``compute_not_drained``, ``drain_not_filled``
     - drain reads never meet compute or a fill beat on the same sub-banks
     - pdr
   * - ``fill_lo_free``, ``fill_hi_free``
     - positions 1024 to 2047 are filled only into an empty buffer or the
       one under drain, 0 to 1023 also while it waits for its drain
     - pdr
   * - ``fill_behind_drain``, ``limit_falls_on_done``
     - an upper fill beat into the buffer under drain lands in a read burst
       that the last round has passed, and ``t2_hi_limit`` falls only after
       a tile closes
     - pdr
   * - ``compute_owns``, ``drain_owns``
     - each engine works only on a buffer in its own state
     - pdr
   * - ``watch_not_refilled``, ``watch_computed_once``,
       ``watch_drained_once``, ``watch_compute_ends``, ``watch_drain_ends``
     - a closed tile is computed once, then drained once, before its buffer
       is closed again
     - pdr
   * - ``watch_compute_tile``, ``watch_drain_desc``
     - compute and drain get the descriptor of that tile
     - pdr
   * - ``compute_no_idle``, ``drain_no_idle``
     - no filled or computed buffer waits while its engine is idle
     - pdr
   * - ``lo_level_exact``, ``hi_level_exact``, ``lo_falls_on_done``,
       ``hi_falls_on_done``
     - the free levels equal the state of the next fill buffer and fall
       only after a tile closes
     - pdr
   * - ``cover_*``
     - a computed buffer refilled, a blocked drain read, compute beside a
       drain, a watched tile drained, an upper fill beat beside the drain
     - cover, depth 24
   * - ``core_*``
     - engine contract: start taken, no busy without start, done when busy
       falls, RAM idle while not busy
     - pdr
   * - ``drain_*``
     - drain contract: no read into a blocked half, reads and done only
       between a start and its done, not idle while issuing, passed upper
       bursts only inside a drain, never falling there and never read again
     - pdr

.. list-table:: Tile fetcher (``formal/rdma``)
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Meaning
     - Engine
   * - ``ar_id_range``, ``ar_id_distinct``
     - read IDs 0 to 31, never one that is outstanding, so at most 32
       reads are outstanding
     - pdr
   * - ``ar_len_max``
     - bursts of 16 or 8 beats
     - pdr
   * - ``id_held_to_last``
     - an ID returns to the pool only after its last beat
     - pdr
   * - ``tile_beat_filled``
     - every tile beat reaches the fill port two cycles later
     - pdr
   * - ``tile_beat_place``, ``tile_beat_data``
     - it lands at its beat position with its data, or zero
     - bmc, depth 16

The memory model answers only outstanding IDs and ends each burst on its
last beat, with beats of different IDs interleaved freely. A tile beat
reaches the fill port by step 9, so the bounded check is not empty.

.. list-table:: Register block (``formal/regs``, ``MAX_BEAMS`` 4)
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Meaning
     - Engine
   * - ``swap_not_busy``
     - no bank swap while a refill or the reset clear runs
     - pdr
   * - ``commit_refused``, ``commit_error``
     - a COMMIT while one is pending is not taken and ends with PSLVERR
     - pdr
   * - ``table_write_refused``, ``shadow_frozen``
     - nothing in the shadow copy changes while a commit is pending
     - pdr
   * - ``active_on_activate``
     - the active configuration changes only at an activation
     - pdr

.. list-table:: Scheduler (``formal/sched``, ``MAX_BEAMS`` 2)
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Meaning
     - Engine
   * - ``tile_cur_written``
     - a new tile command of block m is offered only after the DONE of
       block m, and before its slot is opened again
     - bmc, depth 9
   * - ``tile_prev_written``
     - the same for block m - 1 when the job reads its overlap
     - bmc, depth 9
   * - ``tag_not_reused``
     - a job descriptor never carries the tag of a job not yet ended
     - bmc, depth 9

The writer model opens the blocks of a stream in order, keeps at most two
open, closes them oldest first, and numbers them below 16. The back end
ends only jobs whose descriptor it took and fills only tiles it was sent.
A tile command of the first job is reached at step 6, but a job that reads
its overlap is not reached within depth 9, so ``tile_prev_written`` is
checked only in simulation.

Results
-------

``make formal`` (the ``formal`` target of ``formal/formal.mk``) was run on
the RTL of the working tree. All 15 proof tasks passed, unbounded where
the engine is pdr and to the stated depth elsewhere. 14 of the 15
``formal_sva_*`` tests passed, and ``formal_sva_sched_stale`` failed on
that run. After the scheduler change described below it passes. The
target took 316 s on two cores that other jobs also
loaded, most of it in ``ram_d12`` (126 s), ``ram_d10`` (57 s) and the two
fetcher tasks (71 s).

After the STOP drain, the buffer identity and the hard-shed mask went into
the scheduler and the fetcher, ``formal-sched-bmc`` (33 s),
``formal-rdma-ids`` (165 s) and ``formal-rdma-place`` (161 s) were run
again and passed, and so did the eight ``formal_sva_sched_*`` and
``formal_sva_rdma_*`` tests. After the sub-bank select change of the tree2
buffers, ``formal-tree2-prove``, ``formal-tree2-cover``,
``formal-tree2-core`` and ``formal-tree2-drain`` and the two
``formal_sva_tree2_*`` tests were run again and passed. After the change
that holds a COMMIT completing on the boundary cycle for the next
boundary, ``formal-regs-prove`` (8 s) and the two ``formal_sva_regs_*``
tests passed. After the kill fixes in the scheduler, the fetcher and the
candidate unit, ``formal-sched-bmc`` (24 s), ``formal-rdma-ids`` (73 s) and
``formal-rdma-place`` (86 s) and the eight ``formal_sva_sched_*`` and
``formal_sva_rdma_*`` tests passed again.

After the upper fill behind the last drain round, ``formal-tree2-prove``
(12 s), ``formal-tree2-cover`` (7 s), ``formal-tree2-core`` (11 s),
``formal-tree2-drain`` (4 s), ``formal-rdma-ids`` (39 s) and
``formal-rdma-place`` (55 s) passed, and so did the two
``formal_sva_tree2_*`` and the two ``formal_sva_rdma_*`` tests. With the
round end on an equal compare, ``formal-tree2-drain`` did not finish within
its 400 s, because the monotone count then rests on the word never passing
the round's last word.

The last whole run of ``make formal``, on the final RTL inside ``.ci/run``
beside the simulator, mutant and coverage steps, passed all 15 proof tasks
and all 15 simulation forms in 676 s. The longest task, ``ram_d12``, took
255 s of its 400 s limit.

Before the proofs were trusted, each harness was run on copies of the RTL
with one planted fault: a swapped word order, a pointer without wrap, a
miscounted output buffer, a dropped skid word, a wrong free level, a wrong
buffer select, a missing drain block, a COMMIT accepted while pending and
a shadow write taken while pending, 25 faults in all. 23 failed a proof
with a counterexample. The miscounted output buffer passes at depth 10 and
fails at depth 12. A butterfly engine that raises done before its last
write did not finish within 5 minutes, and a drain that stops after one
round passes, because the engine contracts do not cover either.

Two scheduler rules are checked in simulation only, by the unit checkers
rather than the proofs:

* Buffer identity. The writer model of the proof keeps at most two blocks
  of a stream open, so an OPEN of block m + 4 before the DONE of block m
  lies outside it. The scheduler keeps bits 3:2 of the last block opened
  in every buffer and sheds a DONE that does not match them, so it needs
  no order between the two events. ``izs_sched_chk`` asserts that the last
  open of a buffer is less than 16 blocks ahead of each DONE, which is
  what two bits can tell apart, and ``sched_reopen`` runs a writer five
  blocks deep.
* Hard shed before the next tile. The scheduler testbench checks that the
  mask of killed tags names the job in the cycle after the open event, and
  ``izs_sched_chk`` asserts that a later tile command of the job is
  accepted only if it was already on offer then. ``izs_rdma_chk`` asserts
  that no tile read of a killed tag is issued, that every beat of its tile
  reaches the fill port as zeros from then on, and that every returning
  beat belongs to the tile being filled.
  ``izs_cand_chk`` asserts that no record or job summary of a killed tag
  leaves, and that detrend marks for dropping every carry write of a
  killed job whose store starts after the kill notice. These run in
  ``sched_kill_offer``, ``rdma_kill_half`` and the back-end kill tests.

The STOP drain has no proof either. ``izs_sched_chk`` asserts that
STOPPING never ends while a unit reports work and that STOPPED follows a
drained cycle, and ``sched_drain`` holds each unit busy in turn.

The checker ``a_tile_prev_written`` runs in ``formal_sva_sched_stale``.
That scenario opens four blocks of one stream before closing the oldest.
The scheduler sheds the job whose overlap buffer the writer reopens
before the job's release, so no tile of that job reads the reopened
buffer. The bounded proof still assumes at most two open blocks per
stream, so the four-deep case is covered by simulation only.

Not proved
----------

* The fetcher delivers beats only into a half whose free level is high
  (``fill_lo_free``, ``fill_hi_free``, ``fill_close_free`` with
  ``-D FILL_LEVELS``). abc pdr did not finish within 14 minutes, because
  the proof needs the count of beats still in flight, and the task is left
  out of ``make formal``. The simulation form runs in
  ``formal_sva_rdma_random`` and ``formal_sva_rdma_reset``.
* Beat placement in the fetcher is bounded at 16 cycles from reset, which
  covers several reads in flight but not a whole tile.
* That a drain covers all four rounds of a tile, and the level-2 values
  themselves, are left to the tree2 testbench. The butterfly engine is
  proved only to keep its start and done contract, not to finish in 5,120
  cycles.
* The scheduler is checked to depth 9 only. abc pdr proved none of its
  properties within 10 minutes, and abc bmc3 needed about 8 minutes for
  depth 11. Skipped blocks, which the writer model of the proof leaves
  out, are covered only by the simulation form.
* ``izs_fifo_ram`` at depth 16 did not finish within 15 minutes.
