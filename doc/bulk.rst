===========
Bulk engine
===========

``imd_bulk`` runs the ``dsm.bulk`` copies of one node. It holds up to 8
copies, reads each one's source in 128-byte packets through the target's
local queue and sends every packet as up to four bulk-channel flits. The
copy id of a flit is the index of its entry in the copy table, so an id is
reused only after every destination has acknowledged the copy that held it.

Pipeline
========

A command from the side router enters a check register, and in the next
cycle the argument checks and the rank translation write it into the
lowest free entry of the copy table. A copy that fails a check is written
as finished with its status and sends nothing. The next command is taken
one cycle later, so the engine accepts a copy every two cycles, and a
ninth copy waits at the issue port until the completion beat of one of
the eight is taken for the warp response port.

One copy at a time is streamed. When the stream is idle, it takes the
next queued copy in rotating order, skipping copies whose destination
mask meets ``hold_dest_i``. A copy has begun once the stream has taken it.
The stream walks the destination range in destination packets. For the
packet at byte ``P`` it issues one local read of 32 consecutive words
starting at source word ``(P + source_offset - dest_offset) / 4``, with
only the lanes that fall inside the copy active. Lane ``n`` of the read is
then word ``n`` of the destination packet, so realignment costs no logic
beyond the address add, and the 32 words always fall on 32 different banks
(16 banks take two waves).

The engine sends each read as a packet read (``lmem_read_t``), which holds
only the start word and the mask of active 16-byte chunks, and
``imd_lmem_mux`` expands it into the warp request of the target's local
port. The read waits in an output register until the multiplexer takes it.

Each read pushes a descriptor (copy, destination mask, sector, the eight
active 16-byte chunks, last packet) into a five-entry queue, and the read
data comes back in order into a five-entry packet buffer. A read is issued
only while the descriptor queue has room, so the buffer always takes the
response and the local port never waits on the engine. The buffer keeps
the low and high halves of each packet in two FIFOs of 2,560 bits and the
poison bits in a third, because the flow refuses a memory above 4,096
bits and five whole packets hold 5,120. The sender emits
the flits of the head packet that hold at least one chunk, one per cycle,
through a link register, and marks ``copy_last`` on the last flit of the
last packet.

.. list-table:: Copy table entry
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - state
     - Free, queued, sending, waiting for acknowledgments, or finished
   * - warp, epoch
     - Warp to complete and the scope epoch at issue
   * - dest, pending
     - Physical destination mask and the destinations not yet acknowledged
   * - start, finish, shift
     - Destination range and the source-minus-destination word offset
   * - txbar_en, txbar
     - Barrier of every flit, in 8-byte units
   * - status
     - ``StOk`` or the first failure seen

Every output of the engine is driven from a register, and no input
reaches an output through logic alone. The valid and ready registers that
also feed logic inside the engine (``cmd_ready_o``, ``read_valid_o``,
``done_valid_o`` and the send stage's ``net_valid_o``) each have a copy
that drives only the port, and ``copy_busy_o`` has a register of its own
instead of an inverter on the free flags. The copies carry ``keep`` so
that synthesis does not merge them with their originals. ``make
synth-bulk`` at 16 SMs maps the engine to 38,415 cells and 7,034 flops,
with no RAM macro and no memory above 2,560 bits, and gives +207.2 ps of
setup slack before placement, on the path from the shared completion
status flop through one buffer to a lane of ``done_o``.

Completion
==========

Every response flit of kind ``RspBulkAck`` clears its source's bit in the
copy's pending mask and, if the copy has no failure yet, records a failing
status. A copy whose last packet was read and whose pending mask is empty
completes with one beat (``op`` ``OpBulk``, ``status`` and every
``lane_status`` equal to the copy's status, ``last`` set), and its entry is
freed when the beat is taken. Finished copies complete in entry order.

A source word read with poison is still sent, because a bulk flit has no
poison bit, and the copy completes with ``StPoison`` unless a failure was
recorded before.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Meaning
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in
     - ``OpBulk`` commands (``issue_cmd_t``)
   * - ``done_valid_o``, ``done_ready_i``, ``done_o``
     - out
     - One completion beat per copy
   * - ``read_valid_o``, ``read_ready_i``, ``read_o``
     - out
     - Packet reads (``lmem_read_t``) to ``imd_lmem_mux``
   * - ``read_rsp_valid_i``, ``read_rsp_i``
     - in
     - Read data, in read order, taken at once
   * - ``net_valid_o``, ``net_ready_i``, ``net_flit_o``
     - out
     - Bulk-channel flits
   * - ``rsp_valid_i``, ``rsp_flit_i``
     - in
     - Every response flit to the node. The engine takes the bulk
       acknowledgments among them at once and ignores the rest
   * - ``count_valid_o``, ``count_mask_o``
     - out
     - A copy that passed its checks, once, one cycle after the checks, with
       its physical mask
   * - ``acked_valid_o``, ``acked_source_o``, ``acked_epoch_o``
     - out
     - One pulse per acknowledgment, one cycle after it, with the copy's epoch
   * - ``epoch_i``
     - in
     - Scope epoch, stored per copy
   * - ``hold_dest_i``
     - in
     - Destinations being exited
   * - ``busy_dest_o``
     - out
     - Pending destinations of begun copies, from the cycle after the copy
       begins until the cycle after the last acknowledgment
   * - ``idle_o``, ``copy_busy_o``, ``copy_start_o``
     - out
     - No copy, command or flit in the engine, and the watchdog view

Local port and request link
===========================

``imd_lmem_mux`` merges the SM's local port and the packet reads into the
target's local port, rotating when both wait, and keeps an owner FIFO so
each response goes back to its requester in order. Both requesters wait
while the request agent's own-rank hold (``own_hold_o``) is high, and
neither is accepted while the owner FIFO is full. Packet reads are not
bound to acceptance order, because a copy is ordered only through its
completion, but they share the hold, and an own-rank flit or wait enters
the target's local queue only behind every packet read that the merge
still holds. The FIFO holds one entry for each cycle of the
local round trip (``LocalRoundTrip`` in ``imd_pkg``) and one more,
because a response frees its entry only in the next cycle. The round trip
runs from the merge taking a request to the target's response. It is six
cycles for a request alone and eight within a stream of one local warp
per cycle, as measured in ``share_drop`` (``make test-top
TOP_CONFIGS=4sm_64k TOP_ONLY=share_drop``) with a probe on the merge that
the testbench does not keep, so the FIFO holds nine entries. With eight,
the FIFO filled under the test's local flood, and the gaps in the local
stream let remote stores take bank cycles at a remote share of 0.

The merged request enters a two-entry FIFO whose output drives the
target's local port, so the port is driven from registers and the ready
toward both requesters comes from the FIFO count. This adds one cycle to
every local-port access and every packet read. The remote load path does
not pass through it.

.. list-table:: Packet read expansion
   :header-rows: 1
   :widths: 25 75

   * - Field of ``lmem_req_t``
     - Value for lane ``n``
   * - ``write``
     - 0
   * - ``active[n]``
     - ``chunks[n / 4]``
   * - ``word[n]``
     - ``start + n``
   * - ``byte_en[n]``
     - all four bytes
   * - ``data[n]``
     - 0

In ``imd_node`` the ordered channel from the request agent and the bulk
channel share the request link. Each has its own credit counter for the
router's input FIFO, and the link rotates between them when both have a
flit and a credit.

Throughput
==========

The packet buffer keeps five reads in flight, which covers a local read
latency of up to 16 cycles at one flit per cycle, counted from the read
register to the response. The read register and the local port FIFO add
one cycle each to that latency, and the link register one cycle to every
flit. The top-level test ``bulk_rate`` measures a 16 KiB copy from
command acceptance to the completion beat.

.. list-table:: Measured copy rate, 16 KiB, in bytes per cycle (target 28.8)
   :header-rows: 1
   :widths: 34 18 12 36

   * - Copy
     - Build
     - Rate
     - Make target
   * - Unicast to an idle SM
     - 4 SMs, 64 KiB
     - 29.8
     - ``make test-top TOP_CONFIGS=4sm_64k``
   * - Multicast to the 3 other SMs
     - 4 SMs, 64 KiB
     - 29.6
     - ``make test-top TOP_CONFIGS=4sm_64k``
   * - Unicast to an idle SM
     - 7 SMs, 96 KiB, 16 banks
     - 29.7
     - ``make test-top TOP_CONFIGS=7sm_96k``
   * - Multicast to the 6 other SMs
     - 7 SMs, 96 KiB, 16 banks
     - 29.6
     - ``make test-top TOP_CONFIGS=7sm_96k``

With four reads in flight, the 7-SM unicast ran at 28.2 bytes per cycle
once the target's warp decode register had added a cycle to every local
read (``make test-top TOP_CONFIGS=7sm_96k TOP_ONLY=bulk_rate``). That
build has 16 banks, where a packet read takes two bank cycles.

``bulk_rate`` has not been run on the 16-SM build. There, ``copy_bandwidth``
(``make test-top TOP_CONFIGS=16sm_256k TOP_ONLY=copy_bandwidth``) measured
a 64 KiB multicast to the 15 other SMs at 31.3 bytes per cycle to each.
