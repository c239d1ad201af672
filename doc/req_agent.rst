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
     - Registered. It is set in the cycle after a command beat with
       own-rank lanes is accepted, and falls one cycle after the last
       own-rank flit has entered the local queue.
   * - ``idle_o``
     - Registered. A beat or completion taken in a cycle clears it for
       the next, because work enters the agent only through those ports.
   * - ``tracker_start_o``
     - Registered, so it is high in the first cycle that the tracker's
       ``tracker_busy_o`` bit is set
   * - ``write_acked_o``, ``posted_fail_o``, ``posted_fail_status_o``
     - Registered when the response arrives, with the tracker's kind and
       offset read at that step, so a posted failure reaches the scope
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
flits and the local port keep program order, because
``own_hold_o`` stays high from the cycle after the instruction's command
beat until the target has taken its last own-rank flit from the own-rank
register.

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
copy count, the in-flight counts and the reports to the scope unit)
belongs to no part and is not laid out.

The table gives the cells at 4 SMs from ``make pnr-synth-<part>``, and
the cells and the worst setup slack at 16 SMs, at the slow corner before
placement, from ``make synth-<part>``. The whole agent is
``make synth-req_agent`` and ``make pnr-synth-req_agent``. Cells exclude
the 11 RAM macros of the reassembler.

================== ============================== ======= ======= ====== ==============================
Part               Module                         Cells,  Cells,  Slack  Worst setup path at 16 SMs
                                                  4 SMs   16 SMs  (ps)
================== ============================== ======= ======= ====== ==============================
``req_coalesce``   ``imd_req_coalesce`` with      50,816  50,940  −753.4 ``issue_beat_i`` to
                   ``imd_req_check``                                     ``own_accept_o``
``req_image``      ``imd_req_image``              36,384  36,384  +35.7  read buffer register to
                                                                         ``read_image_o``
``req_gather``     ``imd_req_gather``             28,062  28,062  −607.6 flit register to ``flit_o``
``req_reassemble`` ``imd_req_reassemble`` with    56,386  56,386  −505.5 ``side_done_valid_i`` to
                   its queues and                                        ``side_done_ready_o``
                   ``imd_req_assembly``
``req_tracker``    ``imd_req_tracker``            8,524   8,524   −618.8 ``rsp_flit_i`` to
                                                                         ``posted_err_next_o``
``req_send``       ``imd_req_send``               12,618  12,618  −455.6 ``push_dest_i`` to ``sent_o``
``req_done``       ``imd_req_done``               3,696   3,696   −617.9 ``done_valid_i`` to
                                                                         ``merged_o``
``req_agent``      ``imd_req_agent``, the parts   205,660 205,021 +245.1 error report register to
                   kept                                                  ``err_o``
================== ============================== ======= ======= ====== ==============================

At 16 SMs the whole agent has 24,755 flip-flops and 45,056 RAM bits. At
4 SMs its own logic outside the parts holds 7,561 cells. Its worst slack
is at its own ports, which are all driven from registers or from
registers through a few gates.

Of the parts, only ``req_done`` has been laid out (``make pnr-req_done``),
and the README gives its result.

Part boundaries
---------------

Only the lane images meet the unit boundary rule of ``syn/imd.sdc``.
They select the buffer they read with their own copy of the gather
stage's buffer register, which loads the coalescer's working buffer in
every cycle as the gather stage's register does, so their outputs come
from flops through one multiplexer. The reassembler registers its
load-completion report to the scope unit itself. The other parts miss the rule on the outputs below.

================== ============================== ==================================================
Part               Outputs later than 20% of the  Of those, reached from an input
                   period
================== ============================== ==================================================
``req_coalesce``   every output but               ``issue_ready_o``, ``own_accept_o``,
                   ``side_valid_o``,              ``own_pending_o``, ``idle_o``, ``alloc_o``,
                   ``side_cmd_o`` and             ``select_o``, ``walk_valid_o``, ``ctx_valid_o``,
                   ``image_write_buf_o``          ``local_err_valid_o`` and the three image write
                                                  outputs
``req_gather``     ``flit_o``                     ``flit_o`` (from ``image_i``)
``req_reassemble`` ``side_done_ready_o``,         ``side_done_ready_o``
                   ``free_o``
``req_tracker``    ``posted_err_next_o``,         both
                   ``query_responded_o``
``req_send``       ``sent_o``, ``sent_write_o``,  all but ``drained_o``
                   ``sent_dest_o``,
                   ``sent_flit_o``,
                   ``head_own_o``,
                   ``head_dest_o``, ``drained_o``
``req_done``       ``merged_valid_o``,            all three
                   ``merged_o``, ``pushed_o``
================== ============================== ==================================================

These outputs carry the agent's handshakes between its parts within one
cycle: the coalescer's selection into the gather stage, the tracker and
the reassembler, the flit that passes an empty injection queue, the
tracker query and the completion that bypasses an empty queue. Each
needs a register, and with it a cycle on the load or completion path,
before its part meets the rule. Inside every part the worst path from
register to register has at least +919 ps (the coalescer). The ports
were listed with an OpenSTA query of the netlists of ``make
synth-<part>``, for outputs with negative slack and for paths from any
input to any output, and no make target writes that list.
