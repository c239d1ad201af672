==========
Scope unit
==========

Every node has one scope unit (``imd_scope``). It counts the writes that
the node has in flight, per destination and fence epoch, and completes
fences and the node's half of the cluster barrier from those counts. The
request agent sends it every fence and cluster-barrier instruction
through the node's side-command router, and its completion beats return
through the node's completion arbiter to the warp response port.

The unit never holds the issue port. It takes one command per cycle, and
at most one command per warp is outstanding because the SM holds a warp
until its completion arrives.

Structure
=========

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``imd_scope``
     - Command register, epoch, release and acquire batches, L1
       handshakes, cluster-barrier phase, parked waits and arrivals,
       completion beats
   * - ``imd_scope_count``
     - The acknowledgment counters and the per-epoch count of local-port
       writes

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Meaning
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in
     - Fence and cluster-barrier instructions. ``cmd_ready_o`` is always
       high
   * - ``done_valid_o``, ``done_ready_i``, ``done_o``
     - out
     - Completion beats, registered
   * - ``epoch_o``
     - out
     - Current epoch, stamped into every flit by the request agent and
       stored per copy by the bulk engine
   * - ``write_sent_i``, ``write_sent_dest_i``, ``write_sent_epoch_i``
     - in
     - A write, atomic or barrier update left the request agent, with
       the epoch in its flit
   * - ``write_acked_i``, ``write_acked_source_i``, ``write_acked_epoch_i``
     - in
     - Its acknowledgment arrived
   * - ``local_write_i``, ``local_write_done_i``
     - in
     - A local-port write was accepted, and the oldest one was performed
   * - ``bulk_count_i``, ``bulk_count_mask_i``
     - in
     - A copy counts once against each destination in the mask, in the
       current epoch
   * - ``bulk_acked_i``, ``bulk_acked_source_i``, ``bulk_acked_epoch_i``
     - in
     - One destination acknowledged a copy of that epoch
   * - ``read_start_i``, ``read_done_i``
     - in
     - A load or atomic instruction started coalescing, and the oldest
       one delivered its last beat
   * - ``posted_fail_i``, ``posted_fail_status_i``
     - in
     - A posted instruction failed at issue or at its target
   * - ``posted_status_o``
     - out
     - First posted failure not yet reported, shown on ``exit_status_o``.
       From the teardown of a block to its next launch it shows the status
       the exit reported, while the posted status starts again from
       ``StOk``
   * - ``l1_drain_req_o``, ``l1_drain_ack_i``
     - out, in
     - Four-phase L1 drain handshake
   * - ``l1_inv_req_o``, ``l1_inv_ack_i``
     - out, in
     - Four-phase L1 invalidate handshake
   * - ``cbar_arrive_o``
     - out
     - One-cycle pulse when the block's last warp has arrived
   * - ``cbar_release_i``
     - in
     - One-cycle pulse when the cluster's phase flips
   * - ``idle_o``
     - out
     - No command, batch, parked wait or count is outstanding
   * - ``fence_busy_o``, ``fence_start_o``, ``wait_busy_o``, ``wait_start_o``
     - out
     - Watchdog view: any fence outstanding, and parked waits by warp.
       ``wait_start_o`` is registered, so a wait's start is seen in the
       first cycle of its ``wait_busy_o`` bit

Counters
========

``imd_scope_count`` keeps one counter per epoch and physical destination,
7 bits wide at 64 trackers, which covers every tracker, the 9 local-port
writes that the local port merge can hold and 8 copies at once. A counter
can rise and fall by up to three in one cycle. The unit only ever needs to
know whether a counter is zero.

Local-port writes count against the own rank in the epoch current in the
cycle after their acceptance. The target performs them in acceptance order, and an
epoch is entered only when its counts are zero, so every local write of
the other epoch is older than every local write of the current one. A
performed write is therefore charged to the other epoch while that epoch
has local writes left, and to the current epoch otherwise, without a
queue of epochs.

The node derives ``local_write_done_i`` from the local port. It keeps one
flag per accepted local request and raises the pulse when the response
of a write leaves the target. The target sends that response only once
every word of the write, merges included, has been written, so the pulse
comes at or after the point the specification counts to.

Releases
========

A release waits in the collecting set until the unit is idle and every
counter of the other epoch is zero. In that cycle the epoch flips and
the whole set, together with a release arriving in the same cycle,
becomes the active batch. The batch waits until the counters of the epoch
it left are zero, for the own rank at block scope and for every rank
otherwise, then runs the L1 drain handshake if any member has device
scope, and sends one beat per member. Releases that arrive meanwhile
collect for the next flip. Each L1 request rises only in a cycle after
its acknowledge was sampled low (states ``RelL1Wait`` and ``AcqL1Wait``),
because the L1 is not reset with the block and may still hold the
acknowledge of a handshake from before a reset.

The batch waits for the writes stamped with the epoch it left, and these
can include writes accepted after its releases. The request agent stamps
a flit with ``epoch_o`` in the cycle the coalescer selects its lanes. A
release enters the agent's side-command register only after every
earlier flit has left the gather register and the send stage, and then
passes the command register here, and the epoch register changes at the
end of the flip cycle. A flip on arrival therefore comes at the earliest
4 cycles after the release was accepted at the issue port and 3 cycles
after the last earlier flit was sent. A flit selected up to the flip
cycle takes the epoch the batch left and can delay it, and a write
stamped after the flip counts in the new epoch and does not.

The batch takes its status when its counts reach zero and clears the
held status in the same cycle. A failure reported in that cycle is kept
for the next release.

Acquires
========

Loads and atomics start coalescing and deliver their last beat in
program order, because the request agent reassembles responses in the
order of their contexts. The unit therefore counts starts and returns
with two 9-bit sequence numbers instead of per-epoch counters. An acquire
records the start count when it arrives. When the active acquire batch
is free, the collecting acquires become the batch with the latest
recorded count, and the batch completes when the return count reaches
it, after the L1 invalidate handshake for device scope. Loads started
later cannot hold the batch, because its target count is fixed.

Cluster barrier
===============

The unit keeps the node's copy of the cluster phase, the parked waits as
a 64-bit warp mask and the block's arrival count. A wait whose phase
equals the node's phase parks. A pulse on ``cbar_release_i`` flips the
phase and moves every parked warp into the collecting acquires as one
group. A wait whose phase has passed joins the group at once. The group
leaves as a single beat with ``warp_mask`` set, ahead of the batch's
fence beats.

An arrive is a release of cluster scope. Its arrival is counted when its
beat leaves, and the beat that brings the count to ``node_cfg_i.warps``
also raises ``cbar_arrive_o`` in the next cycle. The phase and the
arrival count are cleared while ``node_cfg_i.live`` is low.

Timing
======

A release with zero counts takes four cycles from the side command to
its beat at the request agent's completion queue: the command register,
the flip, the drain check and the beat register. An acquire with no reads
outstanding takes the same. The widest logic is the lowest-warp pick
over 64 bits and its index encoder in front of the beat register, and
the counter update with three increments and three decrements.

Every output comes from a register or from registers through a few
gates, and no input reaches an output through logic. ``idle_o``,
``fence_busy_o`` and ``fence_start_o`` gather the state of every batch,
so each is a register loaded from the next state of that state: the
next value of each state machine and of the flags that tell whether a
waiting mask or any counter is non-zero. They therefore show the current
state with no lag, and an assertion compares them with the state in
every cycle. ``cbar_release_i`` reaches ``wait_start_o`` only through
its register.

``make synth-scope`` on the default build maps the unit to 9,166 cells
with 1,081 flip-flops and no RAM. The worst setup slack is +196 ps, from
the register that selects the exit's status to ``posted_status_o``. The
epoch register also feeds every counter, so ``epoch_o`` comes from a
register of its own, which keeps the buffer tree of those loads away
from the port.

Checks
======

The assertions at the end of ``imd_scope`` and ``imd_scope_count`` check
that no counter underflows or passes its capacity, that the epoch is
entered only with all its counters at zero and changes only on a flip,
that both L1 handshakes are four-phase and raised only for device scope,
that a warp has one command outstanding, and that the completion beat
holds while it waits. ``imd_node`` keeps a shadow of the write flits in
flight, built from the flits it sends and the responses it receives, and
checks every counter against it each cycle.

The top-level tests ``scope_release``, ``scope_acquire``,
``scope_posted`` and ``scope_cbar`` cover the rules above.
