======
Router
======

``imd_router`` is a single-hop crossbar with credit flow control on every
link. The top level uses it twice. The request network has two virtual
channels (ordered is channel 0, bulk is channel 1), and the response
network has one. Each input keeps one FIFO per channel, a separable
input-first allocator grants up to two flits per output and cycle, and
each output holds its flits in a shared buffer that drains one flit
per cycle toward the target. The flit is opaque to the router and is
passed in as the type parameter ``flit_t``, so you can use the same
module for both networks.

Parameters and ports
====================

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Parameter
     - Default
     - Meaning
   * - ``Ports``
     - 4
     - Inputs and outputs, 2 to 16, any value.
   * - ``Channels``
     - 2
     - Virtual channels, 1 or 2.
   * - ``InDepth``
     - ``RouterInDepth`` (8)
     - Input FIFO entries per channel, which is also the number of
       credits each source starts with per channel.
   * - ``OutCredits``
     - ``TargetQueueDepth`` (8)
     - Ingress entries per channel at each target, which is the number
       of credits the router starts with per output and channel.
   * - ``flit_t``
     - ``req_flit_t``
     - Packed flit type.
   * - ``Multicast``
     - 0
     - Fork bulk-channel flits with several destinations. The request
       network of a build with ``MCAST`` sets it, and it needs two
       channels.

.. list-table::
   :header-rows: 1
   :widths: 22 10 22 46

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``in_valid_i``
     - in
     - ``[Ports]``
     - A flit is presented on the input.
   * - ``in_channel_i``
     - in
     - ``[Ports][ChannelW]``
     - Its channel.
   * - ``in_dest_i``
     - in
     - ``[Ports][Ports]``
     - Its destination by physical output, one-hot, or on the bulk
       channel of a ``Multicast`` router any non-empty mask.
   * - ``in_flit_i``
     - in
     - ``flit_t [Ports]``
     - The flit.
   * - ``in_credit_o``
     - out
     - ``[Ports][Channels]``
     - One pulse for every input entry that is freed.
   * - ``out_valid_o``
     - out
     - ``[Ports]``
     - A flit is presented to the target, from a register.
   * - ``out_channel_o``
     - out
     - ``[Ports][ChannelW]``
     - Its channel.
   * - ``out_flit_o``
     - out
     - ``flit_t [Ports]``
     - The flit.
   * - ``out_credit_i``
     - in
     - ``[Ports][Channels]``
     - One pulse for every ingress entry the target frees.

``ChannelW`` is 1 for both channel counts. There is no ready signal. A
source must assert ``in_valid_i`` for a channel only while it holds a
credit for that channel, and the router asserts ``out_valid_o`` for a
channel only while it holds a credit for that output and channel. Both
sides start with full credit when ``rst_n`` is released, so you must reset
sources, router and targets together.

Pipeline
========

A flit presented in cycle *t* is on ``out_valid_o`` in cycle *t* + 5 when
nothing competes with it. The five stages are:

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Stage
     - Cycle
     - Work
   * - Buffer write
     - *t*
     - The flit is written into the input's buffer RAM, and its
       destination into the FIFO of its channel.
   * - Allocation
     - *t* + 1
     - Each input offers one head, and each output grants up to two
       offers. The input's buffer RAM reads the offered flit. A granted
       head is popped, and its credit pulse is registered, so
       ``in_credit_o`` pulses in cycle *t* + 2.
   * - Traversal
     - *t* + 2
     - The crossbar moves up to two buffer RAM outputs to each output,
       which writes them into free entries of its buffer.
   * - Pick
     - *t* + 3
     - Each output picks a channel that has a flit and a credit, takes
       the credit and starts the read of the flit from its buffer.
   * - Link
     - *t* + 4
     - The buffer output is loaded into the link register, which drives
       ``out_flit_o``.

The long paths at 16 ports sit in separate stages. The allocation stage
starts from the head registers, the ages and the room registers, and
ends at the FIFO pointers, the ages, the buffer RAM read address and the
room registers of the next cycle. It holds the head read, the channel
pick, one age comparison matrix shared by all outputs and two 16-input
reductions per output. The room of each output is prepared in the cycle
before (see Output buffer), so the counts and comparisons behind it are
not on the allocation path. The 16-way crossbar runs in the traversal
stage from the buffer RAM outputs and the registered grant selects, and
ends at the write ports of the output RAMs.

In ``make synth`` of the previous version the request router had
-459 ps of setup slack before placement at the slow corner, on a path
from a multicast stage's held outputs through the reserved outputs, the
stage's offer, the channel pick, the age comparison, the arbiters and the
fork into an output's room register. Four changes took that path apart.
The room is selected by bounds worked out from the requests beside the
arbiters, so neither the grants nor the fork reach it. The ages of both
channels are compared from registers ahead of the channel pick, and the
bulk offer's age has a register of its own. The reserved outputs are a
register. And the fork test and the stage's requests moved from
``imd_mcast`` into the router, so the stage drives its outputs straight
from registers. Every unit port is now timed with ``syn/imd.sdc``, which
leaves an output 375 ps after the clock edge, so each output's flit is
registered after the buffer read (see Output buffer).

.. list-table:: ``make synth`` at 16 ports, slow corner, before placement
   :header-rows: 1
   :widths: 26 14 14 14 32

   * - Unit
     - Cells
     - Flops
     - Slack
     - Worst path
   * - Request router (``make synth-req_router``)
     - 340,221
     - 19,216
     - +112.7 ps
     - A stage's allowed register through its request, the offer, the
       arbiters and the fork into a stage's age register.
   * - Response router (``make synth-rsp_router``)
     - 225,681
     - 10,880
     - +275.8 ps
     - An output's link register to ``out_flit_o``.
   * - Multicast stage (``make synth-mcast``)
     - 11,584
     - 1,600
     - +275.7 ps
     - A stage's row register to ``stage_flit_o``.

The request router meets the clock by 112.7 ps but must keep 190 ps.
Each head's destination comes from a register at its FIFO's output (see
Input buffer), which keeps the FIFO's read multiplexer off the path, and
every stage's request reads its own copy of the reserved outputs, kept
apart from the others in synthesis. Before placement the stage's allowed
register still drives its requests through unsized inverters and
buffers, a single inverter of fanout 10 takes 216 ps of the path, and
the fork test after the arbiters feeds about 215 ps of buffers before
the stage's registers. The next step is to decide the fork from
registered held outputs one cycle later, which costs multicast bandwidth
unless a second stage per input hides it.

The stage's valid, mask, held outputs and age registers also feed logic
inside the stage, so each has a copy that drives only its port, loaded
with the same next state. Both registers of every pair carry ``keep``,
because synthesis would otherwise merge them and put the inverter and
fanout buffers back in front of the port.

The flit is written into the buffer RAM straight from ``in_flit_i``.
Before placement the minimum input delay of −18 ps is therefore 68 ps
short of the RAM's hold time of 50 ps, and the hold repair of the layout
flow must add the delay.

Allocator
=========

The age of a head flit is the number of cycles it has been at the head of
its FIFO, held in 6 bits and saturating at 63.

Input stage
  A head is eligible when the output buffer of its destination has room
  for its channel. Each input offers the older of its eligible heads. On
  equal ages it offers the channel that was not granted last. While a
  multicast stage waits, the stage takes the place of the bulk head, with
  its own age.

Output stage
  Each output grants the oldest offer and then the oldest of the rest,
  so at most two per cycle. Equal ages are ordered by a rotating pointer,
  which moves one past the first winner after every cycle with a grant.

Each input offers one head, so it receives at most one grant and sends
at most one flit per cycle. Flits of one input channel leave its FIFO in
order and enter one output's channel queue in that order, so order holds
per source, destination and channel.

Grant bound
-----------

An eligible cycle of a head flit is a cycle in which the output buffer of
its destination has room for its channel. A head whose age has not
saturated is granted within ``Ports * Channels / 2`` (rounded down)
eligible cycles in which it is not granted, so at the latest in the next
one. At 16 ports and 2 channels that is 16 missed eligible cycles.

Ages grow by one per cycle, so until the head saturates, every offer that
beats it at its input or its output became a head no later than it did.
At most ``Ports * Channels - 1`` such heads exist when it reaches the
head. In a missed eligible cycle, either its output grants two of them,
or its input offers its other channel's older head, which is granted or
loses to two of them. Every missed cycle therefore removes two of those
heads for good, except the single cycle in which the other channel's head
is itself granted. The assertion ``grant_bound_a`` checks the bound on
every head in every test, counting only cycles before the head saturates.
A head saturates after waiting 63 cycles, which in the tests happened
only while targets withheld credit. Saturated heads share the rotating
tie-break, for which no bound is claimed.

Input buffer
============

Each input keeps the flits of both channels in one one-read one-write
RAM behind ``imd_sram_1r1w``. Only the destination mask and the
multicast mark of each flit sit in the FIFO of its channel, because the
allocator reads them in every cycle. The head entry of each channel sits
in a register at the output of its FIFO, so the allocator never reads
through the FIFO's read multiplexer. A flit goes straight into the head
register when the FIFO behind it is empty, so every head is offered in
the same cycle as with the FIFO alone, and the head register and FIFO
together hold at most ``InDepth`` entries. Each channel owns ``InDepth``
rows of the RAM at a fixed base, and its row pointers advance with the
FIFO's push and pop. A ``Multicast`` router gives every channel one more
row, for the reason given under Multicast.

The flit is written in the buffer write stage. In the allocation stage
the RAM reads the row of the head that the input offers, or the row of
the multicast stage when the stage offers, so the RAM output holds the
flit in the traversal stage and no switch register is needed. A head is
offered at the earliest in the cycle after its write, so a row is never
read in the cycle it is written.

With ``IMD_ASAP7_MACROS`` the RAM of each input is seven
``fakeregfile_32x46`` macros in the response router (288-bit flits,
8 rows) and eight in the request router (365-bit flits, 2 channels of
9 rows at bases 0 and 16).

Output buffer
=============

Each output holds 28 flit entries shared by its channels, with one queue
of entry numbers per channel. A channel may hold at most 24 entries, so
the other channel always finds 4. A bulk flit without credit therefore
never blocks an ordered one. One flit leaves per cycle, from the channel
that has a flit and a credit, rotating between the two when both have.

The entries sit in two banks of 14, each a one-read one-write RAM behind
``imd_sram_1r1w``, and entry ``n`` is row ``n / 2`` of bank ``n mod 2``.
A single flit is written to the lowest free row of the bank with fewer
entries in use. When two flits land in one cycle, the first goes to that
bank and the second to the other, so each bank takes one write. The read
of the flit that leaves is started in the cycle it is picked, and the RAM
output is loaded into the link register in the next cycle. The RAM's
clock-to-output delay alone is 218 ps at the slow corner, which is more
than a unit output may take, so the port is driven from the register.

An output reports room for a channel only while the channel can take two
more flits and each bank has a free row after the writes of the same
cycle, because both grant slots of one cycle may pick the same channel.
A bank that fills while the other still has rows withholds room until one
of its flits leaves. In the router test this costs 0.008 flit per cycle
and input of uniform throughput at 16 ports and 2 channels.

The room is a register. In each cycle the output works out the counts
it will have in the next cycle and prepares the room for none, one and
two flits landing in each channel and in total. The router bounds the
flits that can land from the requests at each output, before its arbiter
decides: one flit in a channel if any request comes from that channel,
two if at least two do, and likewise in total. The bounds select the room
at the end of the allocation, so the room is prepared beside the arbiters
and the allocation starts from a register instead of from the counts.

The bounds are exact when every request comes from one channel and no
stage is among them. Otherwise fewer flits can land than the bounds
allow, and the room of the next cycle can then be short, never long. A
multicast stage's grant is counted as landing, and an output held by a
stage counts the stage's fork in every cycle, so such an output needs one
entry more for room, which is the entry held for the stage. The assertion
``room_safe_a`` checks in every cycle that the room is never reported
without the room worked out from the present counts, and ``room_exact_a``
that the two are equal after a cycle with exact bounds.

With ``IMD_ASAP7_MACROS`` each bank of the request router is eight
``fakeregfile_32x46`` macros (365-bit flits), and each bank of the
response router seven (288-bit flits).

Smaller output buffers fall short of the throughput target. An earlier
version of this router had a separate queue per channel, and on the
throughput test below it delivered 0.55 flit per cycle and input for
uniform traffic in four-flit bursts at 4 entries per channel, 0.66 at 8,
0.75 at 16 and 0.77 at 20. The four flits of a 128-byte store share one
destination, so a collision at an output lasts several cycles, and only
buffering at the output keeps the other outputs fed. A lookahead of two
entries per input channel, estimated with a cycle-level model but not
built, gained at most 0.04 at 4 and 8 entries, because the second entry
nearly always has the same destination as the head. Sharing 28 entries
between the two channels gives a single channel 24 entries for the
storage of 14 per channel.

Multicast
=========

With ``Multicast`` set, ``imd_mcast`` forks every bulk-channel flit whose
mask has more than one bit. Such a flit is marked when it is written into
the input FIFO. When it reaches the head of the bulk FIFO it moves into the
input's multicast stage, which takes the place of the bulk head until the
flit has forked, so a later bulk flit of that input cannot pass it. Moving
into the stage frees the FIFO entry and returns its credit. A stage is
loaded again in the cycle its flit forks, so one input can fork a
multicast flit every cycle.

The stage keeps only the buffer row of its flit, and the flit stays in
that row until it forks. The bulk channel has ``InDepth`` + 1 rows, so
the ``InDepth`` entries that the source can fill behind the stage never
reach the stage's row.

The stage collects its outputs through the normal allocator. It offers
the outputs of its mask that have room and that no stage holds, with the
stage's own age, and each output that grants it is held for it.
``imd_mcast`` keeps the stages and drives every output straight from its
own registers. The router works out each stage's request and the outputs
it still needs, applies the room, decides the fork after its arbiters and
loads the next multicast head, and the stage takes the results into its
registers.

.. list-table:: Ports of ``imd_mcast``
   :header-rows: 1
   :widths: 24 10 66

   * - Port
     - Dir
     - Meaning
   * - ``head_valid_i``, ``head_multi_i``, ``head_dest_i``, ``head_flit_i``
     - in
     - Head of each input's bulk FIFO, its multicast mark, mask and
       buffer row
   * - ``load_i``
     - in
     - The head moves into the input's stage
   * - ``fork_i``
     - in
     - The stage forks in this cycle
   * - ``won_i``
     - in
     - Outputs granted to each stage in this cycle
   * - ``stage_valid_o``, ``stage_age_o``, ``stage_flit_o``
     - out
     - A stage waits, its age and its buffer row
   * - ``stage_mask_o``
     - out
     - The stage's destination mask, valid while the stage waits
   * - ``stage_allowed_o``
     - out
     - The stage may collect outputs, because no older stage with an
       overlapping mask waits
   * - ``reserved_o``, ``holder_o``
     - out
     - Outputs held by a stage, and the holding input of each

A stage requests the outputs of its mask that no stage holds, while it
may collect. It forks when it is offered and its grants of the cycle
cover the outputs of its mask that it does not hold yet, and the next
multicast head of its input is loaded when the stage is empty or forks. In the
cycle it holds or wins every output of its mask, the flit is read from
its row and crosses to all those outputs at once,
through the same write slots as a unicast flit. A freed output credit
therefore goes to the oldest offer at that output, unicast or multicast.

An output held by a stage grants at most one other flit per cycle, and
when the stage forks, its flit takes the output's second write slot. The
held entry is therefore always free when the fork arrives. No change to the
output buffer is needed, because an output that reports room for two flits
keeps room for one after it has taken one.

A stage may collect outputs only while no older stage with an overlapping
mask is waiting. Stages are ordered by the cycle they were loaded, and
stages loaded in the same cycle by input number, lowest first. This rule is
evaluated one cycle ahead from registered state and is conservative, so a
stage can lose one cycle after an older overlapping stage forks, but two
overlapping stages never hold outputs at the same time. The oldest waiting
stage always collects, so every multicast forks once the targets drain,
and it ages like any head, so unicast traffic cannot starve it.

Flits of one input leave in FIFO order whether they fork or not, so order
holds per source, destination and channel for multicast flits as well.

Timing
------

The allocation stage keeps its structure. A stage's offer mask comes from
the registers of ``imd_mcast`` and from the output room, which is a
register as well, so it feeds the same offer multiplexers as a FIFO head.
The age of each input's bulk offer, the stage's while one waits and the
FIFO head's otherwise, is kept in a register of its own, so the stage's
valid does not fan out into the age comparisons, and the ages of both
channels of every pair of inputs are compared from registers before the
channel picks, which only select among the results. After the arbiters, the fork test is an AND
reduction over the outputs, and the fork decides the slot selects, the
pops and the stage registers, but not the room, which is prepared from the
request bounds. The overlap checks and the stage order are computed into
registers for the next cycle and sit on no allocation path. Without
``Multicast`` none of this logic is generated.

The grant bound below is claimed only while no multicast stage is
waiting, and ``grant_bound_a`` counts only those cycles.

Area
====

Most of the router's area is storage and the crossbar. The table breaks
down the 16-port response router of the previous release, which
``make synth-rsp_router`` mapped to 588,518 cells and 47,552 flops. The
FIFO, output and arbiter rows come from the flow's synthesis step run on
each submodule alone as its own top, with ``syn/config.mk``. The last row
is the rest of the unit, which is the crossbar, the switch registers and
the allocation logic.

.. list-table:: Response router before the change, 16 ports
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part
     - Cells each
     - Cells
     - Flops
   * - Input FIFO, 8 entries of 305 bits
     - 11,941
     - 191,056
     - 39,200
   * - Output port with its 14 RAM macros
     - 3,382
     - 54,112
     - 3,184
   * - Age arbiter
     - 1,332
     - 21,312
     - 64
   * - Crossbar, switch registers and allocation
     -
     - 322,038
     - 5,104

The input FIFOs held 82% of the flops. A FIFO of eight 305-bit entries
in flops is 1,772 um2 of cells, while seven ``fakeregfile_32x46`` macros
hold the same flits in 577 um2 of macro area (82.4 um2 each in the
library), and only 8 of their 32 rows are used. The FIFOs therefore
moved into RAM, as the output buffers had before, and only the 17 bits
of destination and multicast mark per entry stay in flops. That FIFO
maps to 741 cells. The RAM output also takes the place of the switch
register, so no pipeline stage is added.

The crossbar selected each slot's flit with a multiplexer tree on an
encoded input number. The flow maps that tree for the 32 write slots of
288 bits to 254,420 cells (23,978 um2), and an AND-OR of the registered
one-hot selects to 122,368 cells (14,109 um2), each synthesized alone.
The crossbar is now the AND-OR. It needs the output speedup of two and
stays the largest part of the router.

Synthesized alone in the same way, the parts of the new response router
are the FIFO of destinations of each input (741 cells, 146 flops), the
output port (3,487 cells, 204 flops, 14 macros) and the crossbar
(122,368 cells), and each input adds seven buffer macros. With the
arbiters they add up to 211,328 cells, without the allocation logic, the
ages and the pointers, against the 588,518 cells of the unit before.
``make synth`` maps the whole response router to 225,681 cells, 10,880
flops and 494,592 RAM bits, and the request router (two channels and
multicast) to 329,488 cells, 17,760 flops and 565,248 RAM bits, the link
registers included.

Reset
=====

``rst_n`` clears the FIFOs, the output buffers, the ages, the pointers and
both sets of credit counters, and every flit inside the router is lost.
No input accepts a flit while ``rst_n`` is low, and a flit presented in
the first cycle after it rises is accepted.

Assertions
==========

Each module ends with its assertions. Between them they check that:

* every destination is one-hot, or a non-empty mask on the bulk channel
  of a ``Multicast`` router, and every channel is in range,
* at most one stage holds an output, an output held by a stage writes no
  other flit in its second slot, and overlapping stages never both
  collect,
* no input FIFO overflows, so every source respected its credits,
* each input gets at most one grant and each output at most two per
  cycle, and only offers are granted,
* no output buffer or channel queue overflows, and entries are written
  only when free and read only when used,
* no credit counter underflows or overflows,
* an output never reports room it does not have, and reports the exact
  room after a cycle with exact bounds,
* the age register of each bulk offer equals the age of the stage or the
  FIFO head it stands for,
* an output with a flit and a credit always sends, and
* every head meets the grant bound.

Verification
============

You run the testbench with::

   make test-router

It builds one Verilator model in ``build/router/`` that runs eight
configurations side by side, at 2, 4, 7 and 16 ports with one and two
channels, each on its own fixed seed. The 16-port configurations use the
package flit types, and the smaller ones a 69-bit test flit. Every
configuration runs:

* random traffic at full and reduced rates, with targets that free their
  entries at random and stall for up to 40 cycles,
* a reset in mid-traffic, followed by a flit on every input in the first
  cycle after reset, and
* a drain, after which every flit, source credit and target entry must be
  home.

The configurations at 4, 7 and 16 ports with two channels also run the
router with ``Multicast`` set. After the random phases they send bulk
flits with random masks of two or more outputs from every input at once,
so masks from different sources overlap, first at full rate, then with
slow and stalling targets, then with nothing but multicast on the bulk
channel against starved targets, and finally with a reset in
mid-multicast. Each phase ends with a drain, which fails on a deadlock as
well as on a lost flit.

The multicast configurations then fill one output's bulk channel while
its target withholds credit and let three flits wait for it, one of them
a multicast that arrives first, second or last. Room for two goes to the
two oldest, so the youngest must leave last. Two multicasts that overlap
on the output must pass in the order they arrived.

The scoreboard keeps the flits sent on each source, destination and
channel, and a multicast flit is expected once on every output of its
mask, and checks every flit that arrives against the oldest one of its
stream, so it finds a lost, duplicated, corrupted or reordered flit. It
also checks that no output sends past its credits. A reset clears it.
The 16-port configurations then measure saturation throughput on
channel 0 with every target freeing an entry each cycle, over 10,000 cycles after 500 cycles
of warm-up, and fail if a figure is under its target. Each configuration
prints one ``PASS`` or ``FAIL`` line, and the run fails if any does.

.. list-table:: Measured at 16 ports, in flits per cycle and input
   :header-rows: 1
   :widths: 40 15 15 15

   * - Traffic
     - Target
     - 1 channel
     - 2 channels
   * - Uniform destinations, four-flit bursts
     - 0.75
     - 0.794
     - 0.786
   * - Permutation
     - 0.90
     - 1.000
     - 1.000

The shortest latency measured is 5 cycles in every configuration. The
most missed eligible cycles measured for one head were 15 against the
bound of 16 at 16 ports and 2 channels, 7 against 7 at 7 ports and 2
channels, and 4 against 4 at 4 ports and 2 channels. No head reached the
saturated age during the throughput measurements. The two-channel router
measures lower because one channel may use only 24 of the 28 entries.
