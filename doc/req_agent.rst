=============
Request agent
=============

Every node has one request agent (``imd_req_agent``). It takes the
warp's instructions from the issue port, coalesces the 32 lane addresses
of a memory instruction into 32-byte request flits, one per sector and
destination rank, and sends them toward the network or the node's own
target. Each flit holds one of ``TRACKERS`` trackers until its response
is in. Responses to loads and atomics are reassembled in lane order and
returned to the warp one register beat per cycle.

Structure
=========

====================== =============================================================================
Module                 Contents
====================== =============================================================================
``imd_req_agent``      Issue skid register, copy limit, side-command steering, error and scope
                       reports
``imd_req_send``       Injection queue, the request link register with both channels' credits and
                       the bulk turn, and the own-rank flit register
``imd_req_done``       Completion queues of the scope unit, the transaction barriers and the bulk
                       engine, and their round-robin merge
``imd_req_coalesce``   Two staging buffers with their commands, lane addresses and grouping results,
                       and the selection of one flit's lanes per cycle
``imd_req_check``      Lane checks, destinations and the same-sector matrix, computed in the cycle
                       after the command beat
``imd_req_image``      Lane images of both staging buffers (2 x 32 lanes x 16 bytes)
``imd_req_gather``     Flit register, byte enables and the byte select from the lane images
``imd_req_tracker``    Tracker allocation, posted-write bookkeeping and acknowledgments
``imd_req_reassemble`` Context and walk queues, response slots, lane extraction and the warp
                       response register
``imd_req_assembly``   Assembly register (4 beats x 32 lanes x 32 bits)
====================== =============================================================================

The coalescer selects one flit's lanes in one cycle and the gather stage
forms the flit from the lane images in the next, so the coalescer sends
one flit per cycle while the other buffer takes the next instruction.
The reassembler scatters one flit's slot into the lanes it served in
each cycle and sends the first register beat in the cycle the last flit
is scattered.

Boundary
========

Every output of the agent comes from a register or from registers
through a few gates, and no input reaches an output through logic, so
the units around it can take its outputs late in the cycle. Apart from
the gate that ``own_hold_o`` drives in the local memory multiplexer, the
node places no logic between the agent and its neighbors.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - How it is driven
   * - ``issue_ready_o``
     - A register loaded from the next state of the enable, the skid
       register and the copy limit. A beat that the coalescer refuses
       waits in the skid register, and the next beat is refused until it
       moves on. An accepted beat passes the empty skid register in the
       same cycle, so the issue path has no added cycle. While 8 copies
       are counted, a command beat is refused in the first cycle it is
       presented and taken in the next unless it is a copy, because the
       ready cannot depend on the beat.
   * - ``link_valid_o``, ``link_channel_o``, ``link_flit_o``
     - The link register into the request router. It carries the
       ordered channel from the injection queue and the bulk channel from
       the bulk engine, one flit per cycle, with each channel's credits
       counted in the agent.
   * - ``bulk_ready_o``
     - The bulk turn register. It is set for the next cycle while the
       bulk channel has credit, and cleared for one cycle after a bulk
       flit has kept an ordered flit waiting, so the channels alternate
       when both have flits. An ordered flit takes the link in any cycle
       the bulk engine leaves it unused.
   * - ``own_valid_o``, ``own_flit_o``
     - The own-rank flit register toward the target's local queue
   * - ``side_valid_o``
     - The coalescer's side-command register, which keeps one valid per
       unit (scope unit, transaction barriers, bulk engine)
   * - ``side_done_ready_o``
     - A register per unit, set while its 2-entry completion queue will
       have room in the next cycle. A completion that finds its queue
       empty is offered to the warp response register in the same cycle
       and queued only if it is not taken. A completion is one beat with
       one status for all lanes and no data, and the queue keeps only its
       operation, warp, warp mask and status.
   * - ``own_hold_o``
     - The OR of the coalescer's and the send stage's own-rank
       registers, the skid register's own-rank flag and the flag of
       barrier waits not yet taken by the target. It is set in the cycle
       after the issue port accepts a command beat with own-rank lanes
       or a barrier wait, also while that beat waits in the skid
       register, and falls one cycle after the last own-rank flit has
       entered the local queue, or in the cycle after the target has
       taken the wait.
   * - ``idle_o``
     - The AND of every part's idle register. A beat or completion taken
       in a cycle clears it for the next, because work enters the agent
       only through those ports.
   * - ``tracker_start_o``
     - Registered, so it is high in the first cycle that the tracker's
       ``tracker_busy_o`` bit is set
   * - ``write_acked_o``, ``posted_fail_o``, ``posted_fail_status_o``
     - ``write_acked_o`` is registered when the response arrives, and
       the posted failure is selected from the tracker's and the
       coalescer's failure registers, with the tracker's kind and offset
       read at that step, so a posted failure reaches the scope
       unit in the cycle its acknowledgment is counted. A lane failure
       reaches it one cycle after the coalescer starts its instruction,
       which is still ahead of any later fence.

The injection queue is passed when it is empty. A flit of the gather
register goes to the link register or the own-rank flit register in the
cycle it is formed, so an empty queue adds no cycle to the request
path. The exit hold is read
at that step from ``hold_dest_i``, and a flit that has left the queue is
counted as busy toward its destination. Because the hold takes effect one
cycle after it is raised, the exit waits one cycle longer before it
trusts the sources' busy flags (see the exit in the interface
specification).

A side command leaves only when the injection queue and the own-rank
register are empty, so every earlier write has been counted. Own-rank
flits, barrier waits and the local port keep acceptance order, because
``own_hold_o`` stays high from the cycle after the instruction's command
beat is accepted until the target has taken its last own-rank flit or
its wait. A beat that waits in the skid register keeps an own-rank flag,
decided at acceptance from the rank map, until the coalescer takes it and
raises its own register. The flag is set only for beats with a lane whose
rank maps to this node, failing lanes included, so other beats in the
skid register leave the local port open. Barrier waits are counted from
acceptance until the target takes them. Every own-rank flit and wait is
therefore offered after at least one cycle of hold, in which the local
port merge took nothing, and the target takes it only behind every
request still queued in the merge (see the local queue in the target's
document).

Storage
=======

The lane images and the assembly register are the two largest stores of
the agent. Both are kept in flip-flops, each in a module of its own.

======================================== ===== ============================== ==============================
Store                                    Bits  Written per cycle              Read per cycle
======================================== ===== ============================== ==============================
Lane images (``imd_req_image``)          8,192 One data beat: all 32 lanes, 4 One flit: up to 32 lanes, each
                                               to 16 byte positions each      at the positions its sector
                                                                              offset covers
Assembly register (``imd_req_assembly``) 4,096 One flit: up to 32 lanes, all  One beat: all 32 lanes
                                               4 beats of each
======================================== ===== ============================== ==============================

A RAM word would have to hold every lane, because every write and every
read of either store touches the lanes in parallel. For the lane images
that leaves one word per buffer, a depth of 2. The read could be started
in the select cycle, when the buffer is already known, so the load path
would keep its length, but the shallowest macro of the platform
(``fakeregfile_32x46``) would be used at 2 of its 32 rows in 90 columns,
at several times the area of the flip-flops. The assembly register leaves no address bit at all, because
a write covers all 4 beats of a lane and a read covers all 32 lanes of
one beat. A RAM would need 4 write ports or one macro per beat, each
used at one row.

The cut is made in the hierarchy instead. The lane images, with their
write and buffer select, are a module of their own (``imd_req_image``),
which the agent instantiates beside the coalescer and which is laid out
as a part of its own. The assembly register and its beat select are the
module ``imd_req_assembly``, which stays inside the reassembler's part.

The logic around the stores is kept small:

* A data beat writes only the byte positions it fills, and a flit only
  the assembly lanes it serves.
* The coalescer groups lanes from the working buffer's state only,
  rather than grouping both buffers and picking one result.
* The gather stage selects each payload byte by the index of its winning
  lane rather than by a one-hot AND-OR over all 32 lanes.
* A scattered lane bypasses the assembly register with its beat 0 value
  alone, because only the first beat can leave in the cycle of a
  scatter.

Synthesis and layout
====================

The agent is too large to lay out whole, so ``make pnr`` lays it out as
the seven parts below (``PNR_REQ_AGENT_PARTS`` in ``syn/pnr.mk``). Each
part is one module that carries the ``keep_hierarchy`` attribute, so the
netlist of the whole agent keeps it as well, and each is synthesized and
laid out as its own top level from the configuration and SDC of every
unit. No part needs a wrapper. The agent instantiates the lane images
and the gather stage beside the coalescer, because the coalescer with
both is past 60,000 cells, and the lane check stays inside the
coalescer's part. The agent's own logic (the issue skid register, the
copy count and the reports to the scope unit) belongs to no part and is
not laid out, as for the target.

.. list-table::
   :header-rows: 1
   :widths: 16 24 12 10 38

   * - Part
     - Module
     - Cells, 16 SMs
     - Slack (ps)
     - Worst setup path at 16 SMs
   * - ``req_coalesce``
     - ``imd_req_coalesce`` with ``imd_req_check``
     - 51,240
     - +213.3
     - working buffer register to ``select_addr_o`` (``select`` split)
   * - ``req_image``
     - ``imd_req_image``
     - 36,384
     - +204.4
     - read buffer register to ``read_image_o`` (``image_read`` split)
   * - ``req_gather``
     - ``imd_req_gather``
     - 28,062
     - +192.8
     - flit register to ``note_o`` (``note`` split)
   * - ``req_reassemble``
     - ``imd_req_reassemble`` with its queues and ``imd_req_assembly``
     - 56,769
     - +215.6
     - ``wrsp_ready_i`` to ``side_done_ready_o`` (``merge_ready``
       split)
   * - ``req_tracker``
     - ``imd_req_tracker``
     - 8,134
     - +198.4
     - free tracker search to ``alloc_ready_o`` (``tracker_count``
       split)
   * - ``req_send``
     - ``imd_req_send``
     - 12,318
     - +210.9
     - room register to ``room_o`` (``room`` split)
   * - ``req_done``
     - ``imd_req_done``
     - 3,702
     - +200.4
     - ``done_valid_i`` to ``merged_o`` (``merge`` split)

The cells and slack come from ``make synth-<part>`` on the default build,
timed at the slow corner before placement with the splits of `Part
boundaries`_. Cells exclude the 11 RAM macros of the reassembler.

Part boundaries
---------------

The parts hand each other the selected flit, its tracker and lane data,
and the merged completions within one cycle. Every such handshake has a
named split in ``syn/imd.sdc``. The driving part must have the signal by
the split's ready time, and the reading part receives it a tenth of the
period (187.5 ps) later, which is left for the wires and the clock skew
between the two parts. The ready times were set from the logic measured
on both sides at 16 SMs, with at least 190 ps of slack left to each side.
The agent's own ports keep the general rule.

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 26 30

   * - Split
     - Ready (% of period)
     - Driving part
     - Reading parts
     - Signals
   * - ``select``
     - 61
     - ``req_coalesce``
     - ``req_gather``, ``req_image``, ``req_tracker``,
       ``req_reassemble``
     - Selected lanes and header, tracker allocation, walk entry and
       context fields
   * - ``context``
     - 48
     - ``req_coalesce``
     - ``req_reassemble``
     - ``ctx_valid_o``
   * - ``image_write``
     - 63.5
     - ``req_coalesce``
     - ``req_image``
     - Lane image write, from the issue port in the same cycle
   * - ``image_read``
     - 29
     - ``req_image``
     - ``req_gather``
     - ``read_image_o``
   * - ``flit``
     - 66
     - ``req_gather``
     - ``req_send``
     - ``flit_o``
   * - ``note``
     - 24
     - ``req_gather``
     - ``req_tracker``
     - ``note_o``
   * - ``tag``
     - 25
     - ``req_tracker``
     - ``req_gather``, ``req_reassemble``
     - ``alloc_tag_o``
   * - ``tracker_count``
     - 35
     - ``req_tracker``
     - ``req_coalesce``
     - ``alloc_ready_o``
   * - ``context_room``
     - 27
     - ``req_reassemble``
     - ``req_coalesce``
     - ``ctx_room_o``
   * - ``free``
     - 33
     - ``req_reassemble``
     - ``req_tracker``
     - ``free_o``, ``free_tag_o``
   * - ``room``
     - 16
     - ``req_send``
     - ``req_coalesce``
     - ``room_o``
   * - ``drained``
     - 31
     - ``req_send``
     - ``req_coalesce``
     - ``drained_o``
   * - ``merge_valid``
     - 48
     - ``req_done``
     - ``req_reassemble``
     - ``merged_valid_o``, from the completion ports
   * - ``merge``
     - 63
     - ``req_done``
     - ``req_reassemble``
     - ``merged_o``, from the completion ports
   * - ``merge_ready``
     - 54
     - ``req_reassemble``
     - ``req_done``
     - ``side_done_ready_o``, from ``wrsp_ready_i``

No split covers a path that leaves a part and returns into it in the
same cycle. Three handshakes formed such a loop, and each was changed
without adding a cycle to any request:

* The coalescer reads back how many trackers are ready and how many
  context entries are free. The tracker gives the number of trackers
  ready in the next cycle before that cycle's allocation (0 to 2), and
  the reassembler the free context entries (0 to 2). The coalescer
  registers both and subtracts its own allocation and push of the last
  cycle, so every tracker and every context entry can still be used.
* The reassembler used to send the walk head's tag to the tracker and
  wait for its responded flag. The tracker now drives all its responded
  flags from registers, and the reassembler selects the head's flag
  itself.
* The reassembler's ready to the completion merge no longer depends on
  the merge's valid. The load walker gives way only to a completion that
  has waited since the previous cycle, so a completion that arrives in a
  cycle in which a load response is ready to leave waits one cycle.

Outputs that only the agent's own logic reads come straight from
registers. The coalescer loads its issue ready from the next state of
its buffers, and every part registers its idle flag. The lane failure
register moved from the agent into the coalescer, and the injected-write
report and the counts of requests in flight moved into the send stage,
so neither part has a path from an input to an output. The agent forms
``own_hold_o`` and ``idle_o`` as the OR and the AND of such registers,
and ``posted_fail_o`` and its status from the tracker's and the
coalescer's failure registers, with the cycle timing given in
`Boundary`_.

The uncontended 128-byte load takes 28 cycles at 2, 4, 8 and 16 SMs
(``make test-top``, ``latency``). The parts have not been laid out with these splits
(``make pnr-<part>``).
