============
Verification
============

The top-level testbench drives every port of ``imd_top`` and checks what
comes back against a transaction-level reference model. Both were written
from the interface specification alone, without reading the RTL of the
units, so a disagreement between the model and the design is settled by
the specification. The router, the target agent, the atomic unit and the
control unit also have testbenches of their own, which this page does not
cover.

Reference model
===============

The model is the package ``imd_ref_pkg`` (``dv/model``). It holds:

* a memory image of every SM, sized by the build's ``SMEM_KIB``, with a
  fault state per word (none, correctable, uncorrectable),
* the launch registers, and the live state, cluster id, rank, size and
  rank map of every node,
* the error log, with every event since the last clear, and the armed
  state of ``ECC_INJECT``.

The testbench applies each transfer to the model at the falling clock edge
after the transfer, in the order the ports accepted them. Within one SM
and one cycle the local request is applied before the issue instruction,
as the specification orders them. When an instruction is applied, the
model performs it on its images and records the response it expects:

* the issue checks of every active lane, in the order of the
  specification (unsupported function, rank, range, alignment, and the
  barrier offset of a store with ``txbar_en``),
* ``StExited`` for a lane whose target is not live or belongs to another
  cluster, with nothing written,
* ``StPoison`` and zero data for a lane that read an uncorrectable word,
  and for an atomic lane, no write,
* ``StPoison`` for a bulk copy that read an uncorrectable source word. The
  copy still lands, and the poisoned word arrives as the read returned it,
  which is zero with good check bits,
* the data of every passing lane, in the beat layout of the
  specification, and the response ``status`` of the lowest failing lane.

Stores are applied lane by lane, so the higher lane's byte wins. Atomic
lanes are performed in lane order, each returning the value it found.
Floating-point results come from the host's double precision, rounded to
binary32, binary16 or bfloat16 by the model's own round-to-nearest-even
routine. Double precision has more than twice the significand bits of
each target format, so rounding the double sum again gives the correctly
rounded sum. Verilator's ``shortreal`` conversions are not used, because
they rounded wrongly on the simulator in use.

The error log follows the rules of the specification's error log section:
one event per failing flit, per ECC error on a word read and per local
request with range errors, the kind 7 report of a posted instruction, the
replacement of a held corrected record by an uncorrectable one, and the
saturating counters. An injected fault lands on the first word the model
writes in the target SM after arming, which matches the design as long as
the test writes exactly one word, as the specification asks.

Ordering and unordered words
----------------------------

Accesses from one SM to one address are performed in acceptance order, so
the model's state at acceptance is the state the access must see. Between
different SMs the order is free. Random traffic therefore gives each
source SM its own region in every memory (the memory is cut into
``CLUSTER_SMS`` + 1 regions, the last for the owner's local traffic), and
its outcome is deterministic.

Where SMs do write the same word without order, the test marks the word
as shared. The model then records every value written to it, a read must
return one of them, and a word at rest must hold the last value of one of
its writers. This accepts every outcome the specification allows for
plain loads and stores and is weaker than a full coherence check. The
conflict tests check the two-party outcomes the specification lists
(remote CAS against local store, 64-bit store against 64-bit add,
sub-word stores to different bytes) explicitly.

The ordering checker for the litmus shapes of the specification (message
passing, store buffering, IRIW and data signaled through a barrier) joins
the model with the fences. A release bounds every earlier write of its SM
in its own scope, and also every write that an earlier release of the same
SM bounds. Both cases follow from the epoch rule of the specification: in
the same batch the release waits for the widest scope, and in a later batch
its epoch change waits for every write of the epoch before. Without fences every outcome of those shapes
is allowed, so a checker now could not fail.

Testbench
=========

The testbench (``dv/tb``) is module-based SystemVerilog with tasks and runs
in Verilator with ``--timing --assert``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Behaviour
   * - ``imd_tb_issue``
     - One per SM. Presents warp instructions beat by beat with random
       gaps between instructions and optional idle cycles between beats.
       Holds a warp while it has a load or atomic outstanding. Takes
       response beats with a random ready and checks the response
       stability rule
   * - ``imd_tb_lmem``
     - One per SM. Presents local requests with random or fixed gaps and
       takes responses with a random ready
   * - ``imd_tb_l1``
     - Two per SM. Four-phase responders for the L1 drain and invalidate
       handshakes, with random delays at each phase
   * - ``imd_tb_apb``
     - APB4 host acting as the work distributor. Serves one queue of
       transfers in order
   * - ``imd_tb_top``
     - Clock, reset, the design, the models above, the scoreboard,
       tasks for launch, the error log and memory checks, and the
       tests

Every test also checks these rules in every cycle:

* no issue or local transfer in the ``bank_rows`` cycles after reset
  release, and none while ``rst_n`` is low,
* no response valid while ``rst_n`` is low,
* response beats hold still while not taken,
* an L1 request is raised only while a device-scope fence is
  outstanding,
* a watchdog ends the test with a failure after ``+timeout`` cycles
  (200,000 by default), and every wait for a response or for idle has
  its own bound.

Most tests end by reading every word of every SM through the local ports
and comparing it with the model.

Running the tests
=================

You run the whole matrix with::

    make test-top

It builds one simulator per configuration in ``build/top_<config>/`` and
runs the tests listed in ``dv/tests/cases/top_tests.txt`` on it. Each test
prints its progress and ends with one line ``PASS <test> <config>`` or
``FAIL <test> <config>: <reason>``. The lines are collected in
``build/top-summary.txt``, and the target fails if any test failed. Use
``make -j8 test-top`` to run configurations and tests in parallel.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Configuration
     - Build
     - Tests
   * - ``16sm_256k``
     - 16 SMs, 256 KiB, 32 banks, 64 trackers, all features (the default
       build)
     - 17 in ``make test-top``, every test of the list in ``make
       test-full``
   * - ``4sm_64k``
     - 4 SMs, 64 KiB, 32 banks, 64 trackers
     - the 75 of group ``all``
   * - ``7sm_96k``
     - 7 SMs, 96 KiB, 16 banks, 32 trackers
     - the 75 of group ``all``
   * - ``2sm_128k``
     - 2 SMs, 128 KiB, 32 banks, 128 trackers
     - the 75 of group ``all``
   * - ``8sm_nofeat``
     - 8 SMs, 256 KiB, without multicast, floating-point atomics and ECC
     - the 75 of group ``all``

The list puts each test in a group. The three tests of group ``full``
(``alltoall``, ``permutation`` and ``share``) run only on ``16sm_256k``.
The 75 of group ``all`` run on the other builds, and on ``16sm_256k`` in
``make test-full``.

A configuration given on the command line replaces the matrix, for
example ``make test-top CLUSTER_SMS=4 SMEM_KIB=64`` or ``make test-top
FEATURES=-MCAST,-FPAMO,-ECC``. To rerun one test by hand, call the
simulator in its build folder::

    cd build/top_4sm_64k
    ./Vimd_tb_top +test=random +seed=12 +verbose

``+verbose`` prints every APB transfer and, on a failed read of a shared
word, where the value read was last written.

Test plan
=========

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Feature
     - Cover points
     - Test
   * - Loads and stores
     - Sizes 1, 2, 4, 8 and 16 bytes, own rank and remote, every lane and
       every beat checked, images compared at the end
     - ``sizes``
   * - Coalescing
     - Contiguous, strided, scattered, broadcast, inactive lanes, one warp
       over several ranks, for every size
     - ``shapes``
   * - Program order across ports
     - Own-rank loads, stores and atomics and local reads and writes on
       the same 512 bytes, with both ports accepting freely
     - ``local_order``
   * - Program order across ports under load
     - One SM keeps its local port busy with warps of 1 to 32 lanes that
       need several waves, on eight hot words, and issues own-rank loads,
       stores and atomics on them back to back with wide instructions. A
       load taken while the request agent still splits the instruction
       before it, with local writes of its word 1 to 18 cycles later, and
       a wide store taken in the same cycle as a local write of its word
       right after a local read, behind 2 to 7 local warps of 4 to 16
       waves. The test counts at the ports the command
       beats taken behind a busy agent with a local request on their words
       after them, and the local requests taken with an own-rank command
       beat while an earlier one waits, and fails if either never happens
     - ``own_order``
   * - Local against remote
     - Remote traffic and local whole-bank writes on the same banks, and
       remote loads and stores on 64 words that the owner's local port
       also reads and writes
     - ``local_remote``
   * - Remote share lowered to 0
     - Remote stores waiting on a target's flooded banks at share 4, then
       the share written as 0 under a fresh flood of writes on every bank.
       A new remote store must not be performed while the flood lasts
       (local probes of the word and the store's cluster release) and must
       be performed once the flood ends
     - ``share_drop``
   * - ECC
     - Single-bit fault corrected, logged and scrubbed (second read clean),
       scrub against a newer store from the same SM and against the
       owner's local write, double-bit fault poisoning a load, a local
       read, a sub-word local merge and an atomic, the record replaced
       (CE then UE), a poisoned word under 32 same-word atomics, repair
       by a full-word store, the interrupt and the log clear. Without ECC,
       ``ECC_INJECT`` stays inert
     - ``ecc``
   * - Issue checks and errors
     - Accesses before launch (``StRank``), a rank mapped to an SM that is
       not live and to another cluster (``StExited``, kind 3 and 7), rank,
       range and alignment lanes at every size and their order, the
       response status of the lowest failing lane, unsupported atomics,
       local range errors (kind 4), barrier-counted stores and barrier
       updates (kind 7), instructions not built (one ``StUnsupported``
       beat), each event checked in the log
     - ``errors``
   * - Clusters and isolation
     - Clusters of 4, 2 and 1 SMs side by side on shuffled SMs, one member
       whose map points a rank into another cluster, random traffic in
       all of them
     - ``clusters``
   * - Launch
     - Refusal with nobody marked, of a live id and onto a live SM, with
       the reporting SM, nothing changed by a refusal, a good launch
       afterwards, ``BLOCK_STATE`` and ``BLOCK_CFG``
     - ``launch``
   * - Registers
     - Identity and build registers, reset values, byte strobes, reserved
       bits, read-only, write-only and unmapped addresses, address bits
       1:0 ignored
     - ``regs``
   * - Backpressure
     - Random traffic with response ready at 10 to 40%, local response
       ready at 10 to 40%, issue gaps and idle cycles between beats
     - ``backpressure``
   * - Reset
     - Reset in the middle of traffic, a request held valid on every
       issue and local port until the first ready cycle, which must come
       after the sweep, then traffic
     - ``reset``
   * - Random state
     - Random mixed traffic from zeroed and from random initial state
       (``+verilator+rand+reset+2``)
     - ``random``, ``random_init``
   * - Atomics
     - Every integer function at 32 and 64 bits on own and remote rank,
       32 lanes of add on one word (returns 0 to 31, leaves 32), every
       function on one word, CAS over whole sectors with half the
       compares matching, floating-point functions on special values
       and random patterns, hand-checked binary32 sums
     - ``atomics``
   * - Requests meeting on one word
     - Remote CAS against a local store at 32 relative delays, remote
       64-bit store against own-rank 64-bit add, sub-word stores from two
       SMs to different bytes of one word
     - ``conflicts``

Synchronization, copies and exit
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Feature
     - Cover points
     - Tests
   * - Ordering checker
     - Hand-built executions, allowed and forbidden, for every rule the
       checker applies
     - ``order_checker``
   * - Litmus shapes
     - Message passing, store buffering, IRIW and data through a barrier
       (with ``txbar`` and with ``cbar``), 300 runs each with random
       delays, local traffic and backpressure, and a histogram of the
       outcomes. Every third batch holds the data write at its home behind
       atomics from the other members, or a local write behind bank
       conflicts, so a release or barrier that does not wait for the write
       is seen
     - ``order_mp``, ``order_sb``, ``order_iriw``, ``order_txbar``,
       ``order_cbar``
   * - Fences
     - The epoch case of the design review, local-port writes covered by
       a cluster-barrier release, a copy covered by a release, the drain
       and invalidate handshakes with random delays, response
       backpressure, a release reporting a failed posted store, a fence
       with nothing outstanding, reset in mid-fence and a fence in the
       first cycle after it, acquires against later loads, releases of
       every scope taken while a release of another scope waits on a held
       store (batches, beats in warp order, the drain raised only after the
       counts are zero)
     - ``fence_epoch``, ``fence_local_cbar``, ``fence_bulk``,
       ``fence_device``, ``fence_backpressure``, ``fence_posted_error``,
       ``fence_idle``, ``fence_reset``, ``scope_release``,
       ``scope_acquire``, ``scope_posted``, ``release_mixed_wait``
   * - L1 handshakes through a reset
     - Device-scope fences whose acknowledges the L1 holds high through a
       3-cycle reset of the block and lowers ``bank_rows`` + 400 cycles
       after the requests fell. After the sweep and relaunch, a request
       must not rise while its acknowledge is high, and each device fence
       must complete after a whole handshake of its own that began after
       the old acknowledge fell
     - ``l1_reset``
   * - Local writes after a block release
     - A stream of local writes of 1 to 32 lanes, one per cycle and many
       of several waves, right after a block release, with the local
       response ready high, low for up to 120 cycles or at 30%, then
       fences of every scope and a read back
     - ``local_release``
   * - Cluster barrier
     - Release latency at 2, 4, 8 and 16 SMs with 1 and 16 warps, clusters
       of different sizes at once, an arrive waiting for pending writes,
       phases back to back, one beat with the mask of every warp released
     - ``cbar_latency``, ``cbar_clusters``, ``cbar_pending``,
       ``cbar_phases``, ``cbar_mask``, ``scope_cbar``
   * - Transaction barriers
     - Bytes before the expect, a local store then an own-rank expect, a
       poisoned barrier with parked waits, 64 parked waits and one more,
       one wake beat per flip with its mask, a wait woken by one copy while
       another copy still lands on the same banks (local reads after the
       wake must find the whole copy), a wait for the next phase parked
       right after a flip with the atomic pipeline idle, then the exit of
       the block holding the barrier
     - ``txbar_early``, ``txbar_own_expect``, ``txbar_poison``,
       ``txbar_waiters``, ``txbar_wake_mask``, ``txbar_copy_wake``,
       ``txbar_flip_park``
   * - Bulk copies and multicast
     - A 16 KiB multicast to four ranks with the consumers waiting on their
       barriers, overlapping multicasts from every SM, eight copies and a
       ninth, a 64 KiB copy, every bad argument, the acknowledgment after
       every earlier flit under bank conflicts, random mixed traffic, reset
       in mid-copy, the copy bandwidths, a source word with an
       uncorrectable error copied aligned, realigned and by multicast, then
       repaired, and the tile case: a 16 KiB multicast counted into every
       destination's barrier against the same copy uncounted, with each
       tile read as soon as its wait completes
     - ``mcast16k``, ``mcast_overlap``, ``copy_eight``, ``copy_64k``,
       ``copy_args``, ``copy_ack_order``, ``copy_random``, ``copy_reset``,
       ``copy_bandwidth``, ``copy_tile``, ``bulk``, ``bulk_rate``,
       ``copy_poison``
   * - Exit
     - A peer's CAS in flight at exit, exit during an inbound multicast,
       exit with the block's own writes unacknowledged, every operation to
       an exited rank, relaunch, reset in mid-exit
     - ``exit_cas``, ``exit_mcast``, ``exit_writes``, ``exit_access``,
       ``exit_relaunch``, ``exit_reset``
   * - Error log
     - Several errors of one node in one cycle and of every node at once,
       overflow, the interrupt raised and cleared
     - ``errlog``
   * - Watchdog
     - Both limits written, a tracker, a copy, a fence and a parked wait
       held past the limit, each logged once inside its window with its
       class and index and left running, the expiry registers set while
       they are held and clear after, items held under the limit never
       logged
     - ``watchdog_limits``

Review cases
------------

Names that begin with ``target_`` are tests of ``make test-target``, as it
prints them.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Coverage
   * - Scrub after a plain load must not overwrite a newer store
     - ``ecc`` (same SM, and the owner's local write behind its own load)
   * - 64-bit store half-granted against an own-rank 64-bit add
     - ``conflicts``
   * - A remote CAS and a local store to one word in one cycle
     - ``conflicts``, ``target_pipe_cas_local_store``
   * - A store right behind a load that corrects its word, on every queue
     - ``target_pipe_correct_then_store``
   * - Plain writes on an atomic's bank in every cycle after it
     - ``target_pipe_atomic_then_writes``
   * - Every response pool one slot from full, all heads offering
     - ``target_pipe_pools_full``
   * - One response pool full while the others have room, all heads
       offering
     - ``target_pipe_pools_full``
   * - A local warp granted in part while remote flits take banks
     - ``target_pipe_warp_partial``
   * - An uncorrectable error under a stream of same-word atomics
     - ``ecc``
   * - A bulk copy's acknowledgment waits for earlier bulk flits
     - ``copy_ack_order``
   * - A block must not exit while inbound accesses are in the network
     - ``exit_cas``
   * - Remote share over all bank cycles
     - ``share``

Measurements
============

The measurements run in the ``16sm_256k`` configuration, except the load
latency and the copy rates, which every configuration measures. Each prints a ``MEASURE``
line beside its target and fails the test when the target is missed.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Measurement
     - Method
     - Target
   * - 128-byte ``dsm.ld`` latency (``latency``)
     - Command beat accepted to last response beat, ``wrsp_ready_i``
       held high, one load at a time, two SM pairs, worst of 16
     - 30 cycles
   * - All-to-all stores (``alltoall``)
     - Every SM stores 128 bytes at 128-byte aligned offsets to random
       other SMs without gaps, while each local port writes 32 banks every
       other cycle. Bytes accepted per SM over a 2,000-cycle window after
       400 cycles of warm-up
     - 75% of 32 B/cycle
   * - Permutation stores (``permutation``)
     - As above, each SM storing to one fixed other SM
     - 90% of 32 B/cycle
   * - Remote share (``share``)
     - SM 0's local port reads or writes all 32 banks every cycle while
       the 15 other SMs load 128 bytes from it. Remote words returned per
       1,000-cycle window, worst of three, at shares 4/16 and 2/16
     - ``BANKS`` x 1,000 x share / 16
   * - Counted copy rate (``copy_bandwidth``)
     - A 16 KiB unicast copy counted into a barrier that shares banks with
       the data, from command accepted to completion beat, against the same
       copy without the barrier
     - 90% of the rate without the barrier
   * - Counted tile multicast (``copy_tile``)
     - A 16 KiB multicast from rank 0 to ranks 4 to 7 (ranks 1 to 3 at
       4 SMs) at 0x4000, counted into each destination's barrier at
       0x3F00 with the expect and the wait issued first, from command
       accepted to completion beat, against the same copy uncounted, in
       both barrier phases
     - 90% of the rate without the barrier

Stores are posted, so the throughput tests count the bytes the issue port
accepts. Once every tracker is busy, the issue port accepts a store only
as an earlier one is acknowledged, so the accepted rate over the window
equals the delivered rate, give or take the trackers' worth of bytes.
The remote share is observed as remote words delivered to the
requesters, which the specification names as the way to observe it.

Results
=======

The figures below come from ``make test-top`` with the seeds of the test
list. The load latency is the same in every configuration.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Measurement
     - Result
     - Target
   * - 128-byte ``dsm.ld`` latency at 2, 4, 7, 8 and 16 SMs
     - 27 cycles
     - 30 cycles
   * - All-to-all stores, 16 SMs
     - worst SM 76.5%, mean 79.0%
     - 75%
   * - Permutation stores, 16 SMs
     - every SM 100%
     - 90%
   * - Remote share 4/16, 16 SMs, 32 banks
     - 8,000 words in every window
     - 8,000 words
   * - Remote share 2/16, 16 SMs, 32 banks
     - 4,056 words in the lowest window
     - 4,000 words
   * - Counted copy rate at 2, 4, 8 and 16 SMs (``copy_bandwidth``)
     - 99.1% (29.63 of 29.90 B/cycle)
     - 90%
   * - Counted copy rate, 7 SMs with 16 banks (``copy_bandwidth``)
     - 99.1% (29.57 of 29.84 B/cycle)
     - 90%
   * - Counted tile multicast to 4 SMs, 16 SMs (``copy_tile``)
     - 99.1% (29.41 of 29.68 B/cycle in both phases), last wait done 549
       cycles after the copy was queued
     - 90%
   * - Counted tile multicast to 3 SMs, 4 and 7 SMs (``copy_tile``)
     - 99.1% in both phases
     - 90%
   * - Counted tile copy to 1 SM, 2 SMs (``copy_tile``)
     - 99.1% in both phases
     - 90%

Without ``MCAST`` (``8sm_nofeat``) the tile case checks only that the
multicast is refused as unsupported.

The all-to-all figure depends on the random destinations. An earlier
build gave a worst SM of 72.1% with the same seed, so the design sits at
the target and some destination patterns can fall below it.

Coverage
========

The coverage build is the ``4sm_64k`` testbench compiled with Verilator's
line coverage and the cover points of ``dv/tb/imd_tb_cover.sv``, which is
bound into ``imd_tb_top`` only in this build. It runs the tests of the
group ``all``. You run it with::

    make coverage

With ``COV_WITH_UNITS=1`` the router, cluster barrier, control, SECDED
and atomic ALU testbenches are compiled with line coverage too and add
their data. They double the compile time of the target.
Each test runs in its own folder under ``build/coverage/run``, where the
simulator writes ``coverage.dat``. A test that fails stops at ``$fatal``
and leaves no data, so only passing tests count, and the report names the
tests without data. The data files are merged by ``verilator_coverage``,
and ``dv/coverage/report.py`` prints one row per RTL file and the totals
from the merged file. The testbench files are not
instrumented (``dv/coverage/coverage.vlt``), so the coverage build takes
about as long as the plain one.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File in ``build/coverage``
     - Content
   * - ``merged.dat``
     - Merged Verilator coverage data of every passing test
   * - ``misses.txt``
     - Every missed line and branch with its source text, files with
       the most misses first
   * - ``run/<test>/run.log``
     - Output of one test

Lines and branches
------------------

The points of every instance of a module are merged. A line counts as
hit when any coverage point that spans it was reached. The branches are
both arms of every ``if`` and conditional operator and every ``case``
arm, as Verilator marks them. A continuous assignment has no line point
of its own, only the arms of its conditional operators. Both figures are taken over every file in
``rtl/`` and must reach 90%.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one per line, as
a file pattern, the lines and a reason. The lines are either a
preprocessor region, from the directive to its ``else`` or ``endif``, or
the exact text of a source line. A rule that matches nothing fails the
report, so a rule cannot outlive the code it was written for. Reachable
logic is never excluded.

Cover points
------------

Each named ``cover property`` and each coverpoint and cross of the
covergroups in ``imd_tb_cover`` is one cover point. A cover property is
hit when it matched at least once, and a coverpoint or cross when every
one of its bins was sampled. The counts are read from ``merged.dat``,
because ``get_coverage()`` returns 0 in Verilator. Every cover point must
be hit.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Feature
     - Cover points
   * - Loads and stores
     - ``cg_access``: every size of load and store, to the own rank and
       to another rank, crossed
   * - Coalescing
     - ``cg_shape``: contiguous, strided, scattered and broadcast lanes at
       every size, crossed. ``c_partial_warp``, ``c_several_ranks``
   * - Ports meeting
     - ``c_own_meets_local`` (an own-rank access and a local request in one
       cycle), ``c_remote_meets_local_write``,
       ``c_remote_meets_local_read``, ``c_cas_meets_local_store`` (a remote
       CAS flit and a local store to its sector in one cycle)
   * - ECC
     - ``cg_error`` (corrected and uncorrectable bins),
       ``c_poison_local_read``, ``c_record_replaced``, ``c_all_lanes_one_word``,
       the poison bins of ``cg_load_response`` and ``cg_atomic_response``
   * - Issue checks and errors
     - ``cg_load_response`` (every status, rank and range errors at every
       size, alignment errors at sizes 1 to 4), ``cg_atomic_response``,
       ``c_mixed_lane_errors``, ``c_access_before_launch``,
       ``c_fp64_atomic``, the exited, range and posted bins of ``cg_error``
   * - Clusters and launch
     - ``c_clusters_side_by_side``, ``c_rank_into_other_cluster``,
       ``c_launch_done``, ``c_launch_refused``, ``c_launch_logged``
   * - Registers
     - ``cg_register`` (a read of every register), ``c_register_error``,
       ``c_register_strobes``, ``c_register_low_bits``
   * - Backpressure and reset
     - ``c_response_stall``, ``c_local_response_stall``,
       ``c_issue_beat_gap``, ``c_reset_in_traffic``, ``c_held_until_ready``,
       ``c_random_initial_state``
   * - Atomics
     - ``cg_atomic``: every integer function at 32 and 64 bits and every
       floating-point function, to the own rank and to another rank,
       crossed
   * - Fences
     - ``cg_fence`` (release and acquire at every scope, crossed),
       ``c_l1_drain``, ``c_l1_invalidate``, ``c_fence_response_stall``,
       ``c_fence_failed``, ``c_reset_in_fence``, ``c_fence_after_reset``
   * - Cluster barrier
     - ``cg_completion``, ``c_cbar_all_arrive``, ``c_cbar_two_clusters``,
       ``c_cbar_wake_several``, ``c_cbar_back_to_back`` (two releases of
       one SM within 40 cycles)
   * - Transaction barriers
     - ``c_store_counted``, ``c_own_expect``, ``c_txbar_wake_several``,
       ``c_txbar_wait_poison``, ``c_txbar_waits_full`` (64 waits parked on
       one SM)
   * - Bulk copies and multicast
     - ``c_bulk_counted``, ``c_copy_multicast_all``, ``c_copy_64k``,
       ``c_copy_bad_args``, ``c_copies_full``, ``c_copy_ninth``,
       ``c_multicast_overlap``, ``c_reset_in_copy``
   * - Exit
     - ``c_exit_cas_inbound``, ``c_exit_bulk_inbound``,
       ``c_exit_atomic_refused``, ``c_relaunch``, ``c_reset_in_exit``
   * - Error log
     - ``c_errors_one_node``, ``c_errors_every_node``, ``c_log_overflow``,
       ``c_irq_raised``, ``c_irq_cleared``, ``c_log_cleared``
   * - Watchdog
     - ``c_watchdog_limit_set``, ``c_watchdog_wait_limit_set``,
       ``c_watchdog_logged``, ``c_watchdog_wait_logged``
   * - Poisoned copies, releases and wakes
     - ``c_copy_poisoned``, ``c_release_behind_release`` (a release taken
       while one of another scope is open on the SM), ``c_wait_after_wake``
       (a wait taken within 16 cycles of a wake on the SM),
       ``c_wake_during_copy``

The litmus outcomes, the ordering checker and the measurements are judged
by the tests themselves and have no cover points.

Coverage results
----------------

The figures below come from one run of ``make coverage`` on the
``4sm_64k`` build with the 72 tests of the group ``all``, every one of
which passed and left data.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Data
     - Lines
     - Branches
     - Cover points
   * - Top-level tests
     - 3,888 of 3,903 (99.6%)
     - 1,276 of 1,296 (98.5%)
     - 95 of 95
   * - Target
     - 90%
     - 90%
     - 95

The misses are these. No test reads or writes the watchdog limit and
expiry registers (``imd_ctrl``), and some watchdog passes and error log
saturations are reached only by their unit testbenches. No test reads a
word with a corrected error through an atomic (``imd_atomic`` and the
count in ``imd_target``) or copies a poisoned word (``imd_bulk``). In
``imd_scope``, a release never arrives while a release of another scope
waits, and an acquire completion is never held by the response port. A side
completion that is not the last (``imd_req_reassemble``) is never seen. The tests
``share_over``, ``ecc_atomic`` and ``scope_mixed`` are written for some
of these. Run on the same build next to the 62, they pass and raise the
figures to 99.3% of the lines and 97.2% of the branches.

The tests ``watchdog_limits``, ``copy_poison``, ``release_mixed_wait``,
``txbar_copy_wake`` and ``txbar_flip_park`` and their cover points came
after this run. They pass on the 2-, 4-, 7- and 8-SM builds with
``make test-top``, but ``make coverage`` has not been run with them, so the
figures above do not count them.

Formal
======

SymbiYosys proves the rules that random simulation reaches least often:
release order, ordering, exclusive ownership, nothing lost or duplicated,
and progress within a bound. Each property is written twice in
``dv/formal``. The form for the proof is one expression over auxiliary
state, because Yosys reads no implication or sequence, and the concurrent
form for Verilator uses ``|->``, ``|=>`` and ``##``. Both sit in one
checker module per unit, selected by the ``FORMAL`` define. In simulation
the rules that the proof assumes about the inputs become assertions on
the testbench.

You run every proof and its fault check with::

    make formal

Each proof prints ``PASS formal-<name>`` or ``FAIL formal-<name>``, and a
proof that times out or ends undecided fails. ``make formal-<name>`` runs
one of them, and the logs are in ``build/formal/``.

The concurrent form of every checker is bound into a testbench that
``make test`` runs, so the properties also hold at full size and under
the testbenches' own traffic:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Checker
     - Bound into
     - Run by
   * - Router, FIFO, multicast stage
     - every ``imd_router``, ``imd_fifo`` and ``imd_mcast`` of the router
       testbench
     - ``make test-router``
   * - Slot ring
     - every ``imd_slot_ring`` of the target testbench
     - ``make test-target``
   * - Cluster barrier
     - the cluster-barrier testbench
     - ``make test-cbar``
   * - Scope unit
     - the scope unit of every node in the top-level testbench
     - ``make test-top``

In simulation the FIFO, slot-ring and scope checkers follow the next
entry, slot or fence whenever they follow none, where the proof picks one
freely. The target testbench also checks that the transaction-barrier unit reports
idle from reset until its first wait or write-back. That check has no
proof.

.. list-table::
   :header-rows: 1
   :widths: 40 22 16 22

   * - Property
     - Module and size
     - Engine
     - Result
   * - A release comes only after every member of the cluster arrived,
       once per phase, exactly 2 cycles after the last arrival, to every
       member in the same cycle, and the phase flips with it
     - ``imd_cbar``, 4 SMs
     - ``abc pdr``
     - full proof
   * - A release completes only after every write, copy and local write
       that the unit counted before it, in its scope, is acknowledged.
       An acquire completes only after every earlier load has returned.
       Every counter equals the writes in flight, so none underflows.
       The unit is idle once nothing has been outstanding for two cycles.
       An L1 request rises only while its acknowledge is low, and a
       device-scope fence completes only after a whole handshake begun
       after it
     - ``imd_scope``, 2 SMs, 32 trackers, warps 0 to 3
     - ``smtbmc bitwuzla``
     - bounded, depth 12
   * - Two flits of one source, destination and channel leave on that
       output and channel, each exactly once and in order. With targets
       that free every entry at once, a flit leaves within 8 cycles
     - ``imd_router``, 2 ports, 1 channel, 2 credits per link
     - ``smtbmc bitwuzla``
     - bounded, depth 12
   * - The same router properties
     - ``imd_router``, 2 ports, 2 channels, 2 credits per link
     - ``smtbmc bitwuzla``
     - bounded, depth 9
   * - An entry leaves exactly once, in push order and with the data it
       was pushed with. The count and both flags agree with the pushes
       and pops
     - ``imd_fifo``, depths 3 and 4, 4-bit entries
     - ``abc pdr``
     - full proof
   * - A slot is allocated only when free. Every allocation is reported
       once and drained once, both in allocation order and only when it
       is retired with no word pending. The oldest such slot is reported
       and offered for draining in that cycle
     - ``imd_slot_ring``, 3 and 4 slots, 2 words
     - ``abc pdr``
     - full proof
   * - Each output credit is held by at most one stage, a valid one whose
       mask contains the output. A stage forks only with every output of
       its mask held or granted in that cycle. A stage behind an older
       stage with an overlapping mask holds no credit and does not fork.
       A staged flit is never overwritten or changed before it forks.
       A stage forks by its second consecutive cycle with no older
       overlapping stage, room on every output of its mask and every
       request granted
     - ``imd_mcast``, 4 ports
     - ``abc pdr``
     - full proof

The router and scope checks are bounded because the output buffers of
the router (28 entries per output, fixed in the RTL) and the 64-warp
masks of the scope unit are too large for ``abc pdr`` to finish in the
time limit. A bounded check only covers traces of its depth from reset,
so the router's bound of 8 cycles is checked for flits sent in the first
cycles of a trace. The FIFO and slot-ring proofs pick the tracked entry
or slot freely and the multicast proof follows every stage, so these
three cover every entry, slot and stage in every reachable state.

The multicast proof takes the allocator as free inputs, so it also holds
for allocators other than the router's. Its bound of 2 cycles comes from
the registered block of a stage behind an older overlapping one, which
clears one cycle after the older stage forks. The same check with a
bound of 1 cycle fails.

The harnesses constrain the inputs only as the specification does, and
each assumption is named in its checker:

* Cluster barrier. A node arrives only while live and once per phase
  (the cycle of its release already counts as the next phase), a
  cluster id is launched on all its members at once, and a block keeps
  its cluster id while live. The proof uses at most four cluster ids,
  which reaches every partition of four SMs.
* Scope unit. Acknowledgments arrive only for writes in flight, local
  writes are performed in acceptance order, counts stay within the
  trackers, local writes and copies, the L1 handshakes are four-phase,
  and a warp has one fence outstanding. Acknowledgments carry no
  identity, so the checker charges each to a write sent after the fence
  whenever it can, which leaves the most earlier writes in flight.
* Router. Sources send only with credit and to one output, targets free
  only entries they hold, and the two tracked flits carry flit values
  that no other flit uses.
* FIFO. None. Pushes and pops are free, and a push to a full FIFO must
  be refused.
* Slot ring. A slot is allocated only while the ring is ready, retired
  once while busy, cleared only in words that are pending, and drained
  only when offered.
* Multicast stage. Each output grants at most one first and one second
  offer, a stage is offered only while valid and requesting, it is
  granted only outputs it requests, and a multicast head has at least
  two destinations.

``make formal-faults`` reruns each proof on copies of the RTL with one
faulty line, listed in ``dv/formal/faults.tsv``, and passes only if
every proof finds its faults. Among them are a release that does not
wait for its counters, a release that enters an epoch with writes
still counted in it (the fault that the litmus tests missed), a FIFO
pointer that does not wrap at depth 3, a reused ring slot that is never
reported, and a multicast block that never clears.

Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds one row per deliberate
one-line fault: the file and line, the old text, the new text and the
make call of the test that must catch it. ``scripts/mutants.py`` draws
the lines with ``shuf`` over each unit's logic lines, half of them in
control logic, and picks each fault from a fixed list of operators. When
a unit lands, you draw its share with its own files and test, which only
appends rows::

    python3 scripts/mutants.py draw --unit scope --count 4 \
      --test "test-top CLUSTER_SMS=4 SMEM_KIB=64 TOP_ONLY=fences" rtl/imd_scope.sv

``make mutants`` applies every row to a copy of the RTL and runs its
test. A row whose test is ``eqy`` is proved equivalent instead, with the
settings in ``dv/mutants/<row>.eqy``. Rows that share a test build are
compiled into one copy and picked at run time, and that copy must first
pass all its rows' tests with no mutant picked. The tests of a row's
``TOP_ONLY`` list then run one at a time in their order, and the first
that fails kills the mutant, so each list starts with the cheapest test
known to kill it. A test that fails, on the testbench's cycle limit as
well, kills the mutant. A failed build, a wall-clock time-out or a proof
that crashes gives no verdict and fails the row. The target and control
testbenches stop at their first failure in these runs
(``TB_ARGS=+stop_on_fail``), so a killed row does not run the rest of
the testbench.

Rows M34, M37, M40 and M43 to M46 and M48 are written by hand beside the
drawn rows. Each takes out one part of a fix of the bank pipeline review
(rows 23 to 26 of the design review) or of the handling of a local warp
granted in part, and runs only the target test that covers it, named by
``TB_ARGS=+test=<task>``, so a row costs one 4-SM target build. That
``TB_ARGS`` replaces ``+stop_on_fail``, which a run of one test does not
need. The table holds 38 rows, 30 drawn and 8 written by hand. M45 is
caught by the testbench's own check of the stores in the banks in the
rounds with the pools at different distances from full, and M40 by the
slot ring's assertion ``room_matches_count_a``.

When a row's line has moved, the run finds the old text in the same file
and writes the new line number into the table, which you then commit.
Where the text repeats in the file, the run takes the copy below the
row's anchor, the nearest line above the drawn line that appears once in
the file. ``python3 scripts/mutants.py anchor`` records the anchor of
every row that is still at its line. A row leaves the table only when its
text is gone or the mutated RTL does not build, and the run says so.

A waived row carries its argument for equivalence in the table. M09 is
waived because no proof of it finished on the whole coalescer. M19 takes
the last barrier flip again in every cycle until the atomic pipeline
completes another operation, so the target never reports idle, and
``txbar_flip_park`` kills it by ending with the exit of the block that
holds the barrier.

Continuous integration
======================

``.ci/run`` installs the Debian packages the build uses, checks for
Verilator, slang, Yosys and eqy, and runs the command on the README line
that ends in ``# CI test command``, which is ``make ci``. It counts the
``PASS`` and ``FAIL`` lines, and a ``FAIL`` of a test named in
``dv/known_failures.txt`` is reported as a known issue without failing
the run.

``make lint`` runs Verilator and slang on the four shipped builds
(``default``, ``4sm_64k``, ``8sm_nofeat`` and ``7sm_16b``, with the file
lists ``rtl/build_<build>.f``). ``make elab`` reads the default and 4-SM
builds in Yosys and checks the top level and the first node, because
every node is the same module. ``make test`` runs the top-level matrix
and the unit testbenches of the router, the target with the atomic
pipeline, the arithmetic and SECDED units, the control unit and the
cluster barrier.

``make ci`` runs the stages ``test``, ``mutants``, ``coverage``,
``lint``, ``elab`` and ``formal`` in one make with ``-k``, so every build,
test and proof of every stage draws from the same ``CI_JOBS`` job slots
and no core waits for a stage to end. The C++ compiles of the top-level
builds and the mutant runs take their slots from make as well. The
stages start in that order, which puts the 16-SM build first, because it
and its tests are the longest chain. ``CI_JOBS`` is one per core, but no
more than one per 3 GB of memory, because a 16-SM lint or elaboration
takes about 3 GB and each C++ compile job of the 16-SM testbench about
1.5 GB. Each stage prints its wall time and the CPU time of everything it
ran, and each top-level test and mutant row the CPU seconds of its run at
the end of its ``PASS`` or ``FAIL`` line. Outside ``make ci`` the targets
run one job at a time unless you give ``-j``, for example
``make -j8 coverage``.

The coverage build is the ``4sm_64k`` configuration with the same test
list, so in ``make ci`` its results count as that configuration's tests
and the test stage builds and runs the other four configurations only. A
test that fails in the coverage build prints ``FAIL`` with its name and
fails ``make coverage``. Plain ``make test`` still runs all five builds.

In ``make test`` and ``make ci`` the ``16sm_256k`` build runs 17 tests:
the group ``full``, ``latency``, ``random``, the litmus shapes
(``order_mp``, ``order_sb``, ``order_iriw``, ``order_cbar``,
``order_txbar``), ``cbar_latency``, ``mcast16k``, ``copy_bandwidth``,
``copy_tile``, ``own_order``, ``l1_reset`` and ``local_release``. On the 16-SM build the other 61 tests of group ``all``
would raise the CPU time of ``make ci`` by about a sixth, so they run on
it only in ``make test-full``, which is not part of CI. That target runs
every test of the list on ``16sm_256k``, writes the result lines to
``build/full-summary.txt`` and prints the CPU time of the runs. To run a
few tests of one build, name them, for example ``make test-top
TOP_CONFIGS=4sm_64k TOP_ONLY=random,sizes`` or ``make test-full
TOP_ONLY=reset,bulk``.

Every Verilator C++ compile goes through ccache when it is installed,
with the cache in ``build/ccache``, so a clean clone starts with an empty
cache and ``make clean`` empties it. Make calls below the first, those in
the mutant copies among them, use the first call's cache. Within one CI run
the cache saves the Verilator runtime library (about 18 CPU seconds),
which is compiled once for each set of compile flags instead of once per
build.
The generated files of the mutant copies do not hit, because the selector
package of a copy changes every file that Verilator writes. You can
switch the cache off with ``OBJCACHE=``.

Verilator inlines the top-level test tasks at every call. The files
that define nothing but their coroutines hold 23 to 25 MB of C++ in
every configuration. The build finds them in Verilator's output, in the
root class or in the class of the testbench module, and compiles them at
``OPT_SLOW`` (-O0) with the constructors. The RTL and the bus models stay
at -O1, because the runs spend their time there. The RTL part grows with
the number of SMs, because Verilator folds each node's port connections
into its own copy of the node's functions (54 MB of C++ in all at 2 SMs,
116 MB at 7 and 248 MB at 16). Measured side by side on the 2-SM build,
the test files at -O0 cut the build from 338 to 223 CPU seconds, and its
72 tests took 112.5 CPU seconds against 111.2. Keeping the tasks out of
line with ``/*verilator no_inline_task*/`` is not possible in Verilator
5.052, which refuses it (IMPURE) for every task that reads a testbench
signal.

The unit testbenches of the router, the target, the control unit and the
cluster barrier compile at -O0, because each run is short next to its
build. The arithmetic units compile at -O2, because the floating-point
test runs several million operations.

The request agent's lane images and the target's local response slots
are written with a constant index. The slang frontend turns a write at a
variable index inside a loop over lanes into a multiplexer across the
whole store, which took elaboration past 25 CPU minutes per build.

Known failures
==============

The tests that fail against the current design stay in the suite and are
listed, each with its reason, in ``dv/known_failures.txt`` and in the
README's known issues.
