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

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``imd_req_agent``
     - Issue skid register, copy limit, side-command steering, error and
       scope reports
   * - ``imd_req_send``
     - Injection queue, the request link register with both channels'
       credits and the bulk turn, and the own-rank flit register
   * - ``imd_req_done``
     - Completion queues of the scope unit, the transaction barriers and
       the bulk engine, and their round-robin merge
   * - ``imd_req_coalesce``
     - Two staging buffers with their commands, lane addresses and
       grouping results, and the selection of one flit's lanes per cycle
   * - ``imd_req_check``
     - Lane checks, destinations and the same-sector matrix, computed
       in the cycle after the command beat
   * - ``imd_req_image``
     - Lane images of both staging buffers (2 x 32 lanes x 16 bytes)
   * - ``imd_req_gather``
     - Flit register, byte enables and the byte select from the lane
       images
   * - ``imd_req_tracker``
     - Tracker allocation, posted-write bookkeeping and acknowledgments
   * - ``imd_req_reassemble``
     - Context and walk queues, response slots, lane extraction and the
       warp response register
   * - ``imd_req_assembly``
     - Assembly register (4 beats x 32 lanes x 32 bits)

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
the units around it can take its outputs late in the cycle. The node
places no logic between the agent and its neighbors.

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
       own-rank lanes is accepted, as before, and falls one cycle after
       the last own-rank flit has entered the local queue.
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
cycle it is formed, which is the cycle in which it used to leave the
queue head, so the request path keeps its length. The exit hold is read
at that step from ``hold_dest_i``, and a flit that has left the queue is
counted as busy toward its destination. Because the hold takes effect one
cycle after it is raised, the exit waits one cycle longer before it
trusts the sources' busy flags (see the exit in the interface
specification).

A side command leaves only when the injection queue and the own-rank
register are empty, so every earlier write has been counted. Own-rank
flits and the local port keep program order as before, because
``own_hold_o`` stays high from the cycle after the instruction's command
beat until the target has taken its last own-rank flit from the own-rank
register.

Storage
=======

The lane images and the assembly register are the two largest stores of
the agent. Both are kept in flip-flops, each in a module of its own.

.. list-table::
   :header-rows: 1
   :widths: 20 12 34 34

   * - Store
     - Bits
     - Written per cycle
     - Read per cycle
   * - Lane images (``imd_req_image``)
     - 8,192
     - One data beat: all 32 lanes, 4 to 16 byte positions each
     - One flit: up to 32 lanes, each at the positions its sector
       offset covers
   * - Assembly register (``imd_req_assembly``)
     - 4,096
     - One flit: up to 32 lanes, all 4 beats of each
     - One beat: all 32 lanes

A RAM word would have to hold every lane, because every write and every
read of either store touches the lanes in parallel. For the lane images
that leaves one word per buffer, a depth of 2. The read could be started
in the select cycle, when the buffer is already known, so the load path
would keep its length, but the shallowest macro of the platform
(``fakeregfile_32x46``) would be used at 2 of its 32 rows in 90 columns.
That is about 9,200 µm² of macros per node against about 2,400 µm² of
flip-flops. The assembly register leaves no address bit at all, because
a write covers all 4 beats of a lane and a read covers all 32 lanes of
one beat. A RAM would need 4 write ports or one macro per beat, each
used at one row.

The cut is made in the hierarchy instead. The lane images take 8,192 of
the coalescer's 12,911 flip-flops, and with their write and buffer
select they leave the coalescer for ``imd_req_image``. The assembly
register and its beat select leave the reassembler for
``imd_req_assembly``. A module is laid out as its own unit only if
synthesis keeps it (``SYNTH_MINIMUM_KEEP_SIZE``), and ``make synth``
kept neither of the two (next section). The aim is to keep the
coalescer and bring the reassembler under the 60,000 cells that fit a
layout run in 24 GB. Before the change the coalescer had 57,704 cells of
its own and the reassembler 65,452 (next section).

The logic around the stores was reduced at the same time:

* A data beat writes only the byte positions it fills, and a flit only
  the assembly lanes it serves.
* The coalescer groups lanes from the working buffer's state only,
  instead of grouping both buffers and picking one result.
* The gather stage selects each payload byte by the index of its winning
  lane instead of a one-hot AND-OR over all 32 lanes.
* A scattered lane bypasses the assembly register with its beat 0 value
  alone, because only the first beat can leave in the cycle of a
  scatter.

Synthesis
=========

You can synthesize the agent alone with ``make synth-req_agent``. On
the default build (16 SMs, 64 trackers) ``make synth`` gave the figures
below. Cells are each module's own and exclude the RAM macros. The
tracker is flattened into the agent and the walk queue into the
reassembler.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Module
     - Cells
     - Flip-flops
     - RAM bits
   * - ``imd_req_agent`` with ``imd_req_tracker``
     - 17,949
     - 3,202
     - 0
   * - ``imd_req_coalesce`` with ``imd_req_image``
     - 65,781
     - 12,887
     - 0
   * - ``imd_req_check``
     - 23,547
     - 766
     - 0
   * - ``imd_req_gather``
     - 28,392
     - 257
     - 0
   * - ``imd_req_reassemble`` with ``imd_req_assembly``
     - 53,673
     - 5,574
     - 24,576
   * - Context queue (``imd_req_ram_fifo``)
     - 2,811
     - 566
     - 20,480
   * - Total
     - 192,153
     - 23,252
     - 45,056

The worst setup slack is +447 ps at the slow corner, from the
coalescer's working state to the posted-failure status output. The
reassembler is now under 60,000 cells. Synthesis did not keep
``imd_req_image`` or ``imd_req_assembly`` as modules of their own, so
the lane images sit in the coalescer, which is above 60,000 cells. To
lay out the coalescer as a unit, ``imd_req_image`` must carry the
``keep_hierarchy`` attribute, as the target's parts do. Before the
stores moved, the agent mapped to 210,740 cells with +641 ps, the
coalescer to 57,704 cells of its own, the gather stage to 43,314 and
the reassembler to 65,452. The top-level tests (``make test-top``) pass
on the 4-, 2- and 7-SM builds, and the uncontended 128-byte ``dsm.ld``
still takes 23 cycles against the specification's 30 (``latency``).

With every output registered as described in `Boundary`_, ``make
synth-req_agent`` on the default build maps the agent to 204,852 cells
with 25,746 flip-flops and 45,056 RAM bits. The worst setup slack is
+245 ps, on an output of the error report register (``err_o``), and
every output meets the 375 ps of the constraints with at least that
margin. The load latency is unchanged at 23 cycles at 2, 4 and 16 SMs
(``make test-top``, ``latency``).
