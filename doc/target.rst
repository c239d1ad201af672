============================
Target agent and atomic unit
============================

Every node has one target agent (``imd_target``). It owns the node's
shared memory, takes requests from the request network, from the node's
own request agent and from the local port, and answers each of them. The
atomic unit (``imd_atomic``) sits inside it and performs every
read-modify-write: atomics, sub-word stores, transaction-barrier updates
and scrubs. The barrier engine (``imd_txbar``) parks barrier waits and
completes them when their barrier flips.

The memory is ``BANKS`` banks of 32-bit words (32 by default, or 16).
Word ``w`` lies in bank ``w mod BANKS`` at row ``w / BANKS``. Each bank is
one ``imd_sram_1rw`` of ``bank_rows`` rows, 39 bits wide with ``ECC`` and
32 bits without. A bank does one read or one write per cycle.

Structure
=========

The target is split into these modules.

============================ =============================================================
Module                       Contents
============================ =============================================================
``imd_target``               Connects the parts below, and takes the local entries in
                             order
``imd_target_core``          Initialization sweep, bank port registers, the register of
                             the operation reading its banks, error injection, scrub
                             queue and error report
``imd_target_ingress``       The two channel queues and the local queue
``imd_target_banks``         The bank macros, the select of each macro between its port
                             register and the write-back, and the read decoding
``imd_target_flit``          Head of one flit queue: checks, word sorting and encoding,
                             the offer registers of its plain words and of its one
                             operation, retirement, and on the bulk queue the register of
                             the waiting barrier update. Used for the ordered queue, the
                             bulk queue and own-rank flits
``imd_target_warp``          Head of the local queue for local-port warps, as the three
                             parts below
``imd_target_warp_load``     Decode of a warp as it leaves the local queue: lane checks,
                             one word compare per pair of lanes, the leader of each word,
                             the byte merge and encoding of writes, and the decode
                             register of two warps
``imd_target_warp_head``     The head register, its pending lanes, read sharing, the
                             offer register of one merge, the local response slot count
                             and the order of the decode register
``imd_target_warp_picks``    The same-address hold and the offer registers of a quarter
                             of the banks, with one ``imd_target_warp_bank`` per bank
``imd_target_warp_bank``     The next lane of one bank, with its row and encoded write
                             data
``imd_target_arb``           Per-bank grants from the offer registers, the remote share
                             and the choice of the one operation that enters the atomic
                             pipeline
``imd_target_rsp``           Response slots of the ordered queue and of own-rank flits
``imd_target_lrsp``          Responses of the local port, as one
                             ``imd_target_lrsp_slots`` and four ``imd_target_lrsp_lanes``
``imd_target_lrsp_slots``    Response slots of the local port, lane status and the local
                             write completions
``imd_target_lrsp_lanes``    Local response data of eight lanes and their crossbar from
                             the banks
``imd_slot_ring``            In-order slot bookkeeping shared by both response modules
``imd_target_merge``         Response output queue and its grants to the three response
                             sources
``imd_txbar``                Barrier waits: the wait head, the table of 64 waiters and the
                             completion beats
``imd_target_bulk``          Error state per source and copy, and the bulk
                             acknowledgments with the write-backs each one waits for
``imd_atomic``               The read-modify-write pipeline: four stages and the
                             write-back register
``imd_target_pkg``           Types shared by these modules
============================ =============================================================

Queues
======

Remote flits arrive on two channels. Each channel has its own queue of
``TargetQueueDepth`` (8) entries, and the router holds one credit per
entry. The oldest entry of a queue sits in a register in front of the
other seven, so the flit head reads it from flops, and a flit that
arrives at an empty queue goes straight into that register. A flit leaves
its queue when the queue's valid and the head's ready are both high, and a
credit pulse on ``net_credit_o`` returns one credit in the next cycle.

The local queue holds, in acceptance order, local-port warps, barrier
waits and own-rank flits. It has four entries, one of them a register at
its head. The local port, the wait port and the own-rank port are ready
from registers while the queue holds at most one entry, so each of them
can be accepted in the same cycle. Requests accepted in one cycle are
queued in this order: the local port, then the wait, then the own-rank
flit. The request agent queues every own-rank flit older than a wait
before it offers the wait, so an own-rank flit offered beside a wait is
younger. The local queue serves one kind of entry at a time: an
own-rank flit goes to its flit head, a warp to the warp head and a wait
to the barrier engine. Own-rank flits follow each other as they do on the
channels, and warps follow each other through the warp head. Any other
entry starts only when the one before it has retired, and an entry
behind a warp starts in the cycle after the warp head is empty, because
that condition comes from the warp head's registers.

The local port merge in front of ``lmem_req_i`` holds up to two
requests, and ``lmem_req_behind_i`` is high while a second one waits
behind the one offered. The request agent closes the merge from the
cycle after it accepts an instruction with own-rank lanes or a wait, and
offers each own-rank flit or wait only after a cycle of that hold, so
every request in the merge is older than it. The wait and own-rank ports
are therefore ready only in a cycle in which at most one request waits in
the merge, and that request is taken in the same cycle, ahead of them.
Their ready register is loaded while ``lmem_req_behind_i`` is low or
while the local port takes the first of two requests.

Each queue is served in order from its head. A head retires in the cycle
in which its last word is granted, and the next entry moves up in the
same cycle. An entry is offered from the cycle after it moves up, so a
head that is granted at once takes one cycle, each flit queue serves one
flit per cycle and back-to-back local warps of one wave take one cycle
each. A flit head's ready comes from its own register. It holds one flit
beside the one it serves, which moves up ahead of the queue, and it is
ready while that place is empty.

A warp leaving the local queue is decoded in that cycle into the warp
head's decode register, and it moves up into the head from there, so a
local warp takes one cycle more than a flit to reach the banks. The
decode register holds two warps. The warp head's ready to the local queue
is a register that is set while the decode register will have room for
another warp and a local response slot is free, so back-to-back local
warps of one wave still move up and retire one per cycle. A warp reserves
its local response slot as it enters the decode register, and the slot is
allocated in the local response module in the next cycle, when the
decoded lane status is in the register.

A flit head reserves its response slot as the flit moves up, so the bank
pipeline never waits for the response network. A bulk flit that is the
last of its copy reserves space for the copy's acknowledgment in the same
way. The head counts the free entries of its pool in a register of its
own (see `Response space`_) and passes the reservation to the response
module one cycle later, which is before the flit's first word can be
granted. The response modules learn of a retirement one cycle later as
well, when its last words are in the banks.

Until the initialization sweep has ended, ``lmem_req_ready_o``,
``wait_ready_o`` and ``own_ready_o`` stay low and no ingress entry moves
up. They rise in the cycle in which ``init_done_o`` rises. Flits may still
arrive against the router's credits and wait in their queues.

Serving a flit
==============

A flit head first checks the flit, in this order.

#. The target is live and the flit's cluster id equals the node's, or the
   flit fails with ``StExited``.
#. The sector lies inside ``SMEM_KIB``, or the flit fails with
   ``StRange``.
#. With ``txbar_en``, the barrier lies inside ``SMEM_KIB``, or the flit
   fails with ``StRange``.
#. ``ReqTxbarWait`` gets ``StUnsupported``, because waits come only from
   the node's own request agent, as does an atomic with a floating-point
   function in a build without ``FPAMO`` or with a 64-bit floating-point
   lane.

A failing flit accesses nothing and is reported once on ``err_o``
(``ErrExited`` or ``ErrRange``, with the requesting SM and the sector's
byte offset).

The words of a flit are then sorted. A load reads every word with a byte
enabled. A store or bulk flit writes each word with all four bytes
enabled directly, encoded as the flit moves up, and sends each partly
enabled word to the atomic pipeline as a merge. An atomic flit sends one operation per
lane to the atomic pipeline. The response of a load carries the whole
sector with bytes not requested set to zero, and the response of an
atomic carries each lane's old value at its word position.

Transaction barriers
====================

Every barrier update is one 64-bit operation (``AopTxbar``) in the atomic
pipeline, on the barrier's word pair. Its operand holds a signed byte
delta in bits 31:0 and an arrival count in bits 47:32. The execute stage
adds the delta to pending bytes, subtracts the arrivals and, when both
results are zero, writes the flipped phase, the reloaded pending arrivals
and zero bytes in the same write-back. The zero test of the byte sum uses
the carry-free identity ``a + b == 0`` exactly when ``a ^ b == (a | b) << 1``,
so the flip does not wait for the adder's carry chain.

A flit head offers its barrier update after its data. Plain words are
written when granted and merges enter the pipeline before the update, so
every byte a flit counts is in the banks when the update writes back.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Flit
     - Byte delta
     - Arrivals
   * - ``ReqTxbarExpect``
     - ``+data[64*k +: 32]``, where ``k`` is the barrier's position in its
       sector
     - 1
   * - ``ReqTxbarArrive``
     - 0
     - 1
   * - ``ReqStore`` or ``ReqBulk`` with ``txbar_en``
     - minus the enabled bytes
     - 0

Byte counts of consecutive store or bulk flits of one queue for the same
barrier are combined. When a head has written its data and the next entry
of its queue is a store or bulk flit of the same kind for the same barrier
that passes its checks and can move up at once, the head retires and
hands its bytes on. Otherwise, after four flits, at the last sector of a
128-byte block and at the last flit of a copy, the head sends one update
for all of them. A stream of 128-byte packets therefore costs one barrier
update per packet, and a head never waits for a flit that has not
arrived.

An ordered or own-rank flit that updates a barrier holds its response
slot until the update has written back. An update releases every held
slot from the oldest up to the one of the flit that sent it, because the
flits it combined are exactly those.

A wait (``wait_i``) enters the local queue. Its head checks the offset
(``StRange`` past ``SMEM_KIB``, then ``StAlign``) and otherwise sends one
read of the barrier (``AopWait``) through the pipeline, with the same
forwarding as every other operation. At write-back the barrier engine
finishes the wait at once if the phase bit differs from the wait's phase,
or parks the warp in its table of 64 waiters with the barrier's pair
index. A write-back that flips a barrier, or any barrier operation that
reads it as uncorrectable, is registered and matched against the table in
the next cycle. A wait that writes back in the cycle of the match read
the barrier after the flip and never parks for it, so the registered
match loses nothing.

Matched and finished warps become ready with their status. The completion
register takes every ready warp that shares the status of the lowest ready
warp as one ``wrsp_t`` beat on ``done_o``, so all warps of one flip leave
together. ``wait_busy_o`` shows the parked warps and ``wait_start_o``
pulses in the cycle after a warp parks. A wait retires from the local
queue in the cycle after its read is granted. The barrier engine drives
every output from its own flops. The valid of the read it offers and
``idle_o``, which covers the 64 ready flags of the table, are registered
from the next state, so each equals its function of the present state.

An uncorrectable barrier word is never written. The error is reported
with ``ErrUncorrected``, every warp parked on the barrier completes with
``StPoison``, the acknowledgment of the flit that sent the update carries
the ``poison`` bits of the barrier's words, and a wait that reads the word
completes with ``StPoison``.

Bulk updates
------------

The bulk head does not wait for its update. The flit that closes a run
retires in the cycle in which its last word is granted and hands the
run's byte count to a one-entry update register, and the next flit moves
up in the same cycle. The register offers its update to the atomic
pipeline ahead of every later merge or update of the bulk head, so the
operations of the bulk queue still enter the pipeline in arrival order.
A bulk word on the register's word pair is held until the update has
entered, and after that by the same-address hold.

The register keeps the update off the banks that the data is using. It
offers the update only in a cycle in which the head asks for neither of
the barrier's two banks and the bulk head was granted neither of them in
the cycle before. Flits of a packet come one per cycle, so the banks of
the last cycle are wanted again four cycles later, one cycle before the
update writes back. With 16 banks each bank takes data every other cycle,
and the write-back comes four cycles after the read, so a slot that is
clear for the read is clear for the write-back as well. Once the update
has waited two cycles, only its read is kept clear of the head. The update is offered at
once when the head cannot go on without it: its remaining words are all held by it, it has merges
waiting behind it, or it has finished its data and needs the register
for its own update. At 32 banks a stream of 128-byte packets whose
barrier shares banks with its data therefore loses no cycle to its
updates, and a copy ends only the last update's trip through the
pipeline later than it would uncounted.

A copy's acknowledgment still follows its last count. When the last
flit of a copy retires, the bulk head reports how many of its operations
have yet to write back, the one in the register included, and the
acknowledgment waits in its queue until that many bulk operations have
written back. The pipeline keeps its order, so these are the operations
of this flit and of every flit before it. A release at the source
therefore covers every byte the copy counted, and the barrier holds them
when the source learns that the copy is done.

A flit that fails at the target (``StExited`` or ``StRange``) writes
nothing, sends no update and never joins a run, so the run ahead of it
sends its own update, and the acknowledgment carries the failure. An
update that finds the barrier uncorrectable writes nothing, is reported,
and wakes every warp parked on the barrier with ``StPoison``. A bulk
acknowledgment carries no poison, so it leaves after that write-back
with the copy's status.

When the pipeline does not take the update, because a scrub or another
queue has the operation slot or a write-back holds one of its banks, the
update waits in the register and the bulk head goes on writing data. The
head stops only when it closes its next run while the register is still
full, so at most one run of the bulk queue waits for its count.

Updates from the other queues, from other copies and from waits meet the
bulk update only in the atomic pipeline, where the operations on one
barrier are serialized with forwarding. A waiting bulk update has the
same effect as a bulk flit that arrives a few cycles later, which the
bulk channel allows, because a copy is ordered with other requests only
through its barrier. The counts reach the same pending bytes in any
order, and a phase flips only when bytes and arrivals are both zero, so
a wait wakes at the write-back of the update that brings in the last
counted byte, when every byte counted is in the banks. Later flits for
the same barrier, from the same copy or another, combine behind the
waiting update as usual.

The target is not idle while an update waits in the register or an
acknowledgment waits for its write-backs, so a block exit waits for
both. Reset clears the register and the acknowledgment queue.

Bank pipeline
=============

A bank access takes three registered stages, so no path runs from the
state of one part of the target through a second part into a third in
one cycle.

======= ====================================================================
Stage   Work
======= ====================================================================
Offer   Every head registers what it asks for in the next cycle, decided from
        its own registers and the same-address hold: per bank the request,
        row, write flag, encoded write data and pair mask, and for every
        operation source the one operation with its words
Grant   ``imd_target_arb`` reads only the offer registers and its own
        registers, grants every bank, loads the bank port registers and
        clears the granted words in their heads
Bank    Each macro takes its port register, or the write-back of the atomic
        pipeline on the banks it writes, and is read or written
======= ====================================================================

A word granted in one cycle is therefore never offered in the next, and
an operation granted in cycle t enters the atomic pipeline in cycle t+1,
the cycle its banks are read. The read information of a plain read
reaches the response modules with the port registers, in the cycle the
macro is read. The raw codes of a read go from the macros to the atomic
pipeline's correct stage in the next cycle, while ``imd_target_banks``
decodes every read word into a register of its own, so the response
modules take the decoded words and their poison two cycles after the
read.

The bank stage adds one cycle to every access. Every bank grants
independently every cycle, and a head keeps the words it was not granted
for a later cycle. These are the requesters of a bank, in priority
order.

#. The write-back of the atomic pipeline in the next cycle, reserved
   for the operation in the round stage whether or not it writes.
#. A scrub entering the atomic pipeline.
#. The side that is owed bank cycles, with its atomic-pipeline operation
   first and then its plain accesses. On the remote side the ordered and
   bulk heads take turns at going first.
#. The other side, in the same order.

The side that is owed, the turn of the ordered and bulk heads and the
rotation of the operation sources are registers. A bank that only one
requester wants goes to it, so no bank is idle while a request waits for
it, except for the hold and the pair rule below.

The arbiter picks the one operation that may enter the atomic pipeline,
and beside the pick it grants every bank pair once without an operation
and once for the operation of each source, so the pick only selects among
the results. An operation and the plain accesses of a pair meet only in
that pair, because an operation touches the two banks of one pair. The
operation wins its banks unless the write-back holds one of them for
another word, or a plain access of the side ahead of it takes one. The
arbiter keeps its own copies of the atomic pipeline's stages, loaded from
its grants. The write-back banks are decoded a cycle ahead from the copy
of the execute stage and reserved whether or not the operation writes,
and only the test for a shared word takes the round stage's write flag.
The floating-point wait of the atomic pipeline is compared against the
copies of the read and correct stages by bank pair and word position
only, so an operation on another row of the same banks waits as well.

Access rules at the banks
=========================

Pairs
-----

When a flit accesses both words of an aligned 8-byte pair with plain
reads or writes, their two banks are granted together or not at all, and
a held word holds its partner too. A 64-bit atomic reads both
words in one cycle. A 64-bit value is therefore never seen half written.
Words of different pairs may still be granted in different cycles. The
rule covers own-rank flits in the local queue as well, but not local-port
warps, whose lanes are 32-bit accesses granted bank by bank.

Local warps
-----------

A local warp is served in waves. Every bank offers one pending lane that
uses it, and keeps the next eligible lane beside it, so a grant
only selects between the two. The first lanes of a warp are picked from
the decode register as it moves up. While the head has a pending lane
that is not on offer it cannot retire, so the banks pick from the head,
and otherwise they pick from the oldest warp in the decode register. The
choice therefore comes from registers, and a grant only decides whether
those picks are loaded. Each bank offer part follows the order of the
decode register with its own copy of the count and the read pointer, so
that the entry it picks from is also chosen by its own registers. A bank
moves on to the next lane when its lane is granted, when its lane becomes
held, or when it offers none. The lanes that access one word are served
by one access, led by the lowest of them, so a warp whose lanes all use
one word takes one wave. For a read, every lane on the word gets the
value of that read. For a write, the
lanes are merged when the warp is decoded: the byte enables are OR-ed,
and each byte comes from the highest lane that enables it. The merged
word is encoded before the decode register and written in one bank
cycle, or, if its merged enables do not cover all four bytes, it goes to
the atomic pipeline as one merge, so no reader ever sees the word with
only some of the lanes written. The warp offers one merge at a time
beside its plain lanes. A merge over a word with an uncorrectable error
writes nothing and sets the ``poison`` bit of every lane that enabled a
byte of the word. A merged write that covers all four bytes replaces such
a word even where each lane alone wrote part of it. A lane that loses its
bank to a higher-priority requester stays pending and joins a later wave.

Same-address hold
-----------------

A plain read or write is not offered while its word is in the offer
register of any operation source, in the register of the
operation reading its banks, or in the correct, execute or round stage
of the atomic pipeline. Each head decides this from those registers when it
registers its offer, so the hold never waits for a grant. An operation
that could be granted in the same cycle as a plain access is already in
its offer register when that access is decided, so the two meet only at
the bank, where one of them is granted. A write-back needs no compare,
because its bank is reserved for it. A merge of a warp waits only for
the pipeline stages, and an operation does not wait for an operation
ahead on its word, since it takes that operation's result by
forwarding.

Remote share
============

The remote share is set in sixteenths (``REMOTE_SHARE``, 0 to 16, larger
values act as 16). The arbiter keeps a signed deficit in sixteenths of a
bank cycle. In every cycle in which a remote head has work, the deficit
grows by ``share`` x ``BANKS`` plus one and shrinks by 16 for every bank
granted to the remote side. Each cycle is charged in the next one, from
the registered count of its remote grants, and a register set from the
charged deficit says that the remote side is owed bank cycles and goes
first. The deficit is clamped to -4 x 16 x ``BANKS`` below, and above to
that bound plus one cycle's largest charge (16 x ``BANKS`` + 1), so the
late charge never loses credit at the clamp.

The charge covers all ``BANKS`` bank cycles of every waiting cycle, not
only the contended ones, so remote traffic receives at least its share of
all bank cycles whenever it can use them. The extra sixteenth per cycle
(62.5 bank cycles per 1,000 cycles) covers the deficit's swing of up to
the two cycles of grants between a charge and the register that reads
it, so a 1,000-cycle window never ends below the share.
Remote traffic cannot exceed one flit, eight words, per cycle, because the
router delivers one flit per cycle, so a share above eight words per cycle
gives remote traffic every word it offers.

A share of 0 keeps the remote side from going first whatever the deficit,
so from the cycle after the share reaches the target, remote traffic
gets only the banks that local traffic leaves free. A share lowered to any
other value keeps the deficit earned at the old share. This is left as it
is, because the clamp bounds the carried credit to about 5 x ``BANKS``
bank cycles and it can only raise the remote share above its new minimum.

Atomic pipeline
===============

``imd_atomic`` accepts one 32-bit or 64-bit lane operation per cycle. An
operation is one of an atomic function, a sub-word merge, a barrier update
or wait, or a scrub. It passes four stages of work and then the write-back
register, which drives the bank write and the completion straight from
flops. An operation that enters in cycle T writes its banks in cycle T+4.

========== ===== ===================================================================================
Stage      Cycle Work
========== ===== ===================================================================================
Read       T     The operation wins its banks (both words of a 64-bit operation) and reads them,
                 with ``enter_i`` high
Correct    T+1   SECDED correction of ``read_code_i``, the forwarding multiplexer, floating-point
                 unpack and classification, and the register of the ECC report
Execute    T+2   Integer function, merge, barrier update, floating-point exponent compare,
                 alignment, add and normalize
Round      T+3   Floating-point rounding and ECC encoding into the write-back register
Write-back T+4   The register drives the bank write, ``done_o`` and the forwarded value
========== ===== ===================================================================================

The correct stage only unpacks and classifies the floating-point
operands, and the execute stage compares and aligns them, because the
correct stage already holds the bank read, the SECDED correction and the
forwarding multiplexer.

The ports of ``imd_atomic`` are these.

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Port
     - Direction
     - Meaning
   * - ``enter_i``, ``op_i``
     - in
     - An operation enters, and its banks are read in this cycle
   * - ``read_code_i``
     - in
     - Read data of every bank, one cycle after ``enter_i``
   * - ``correct_stage_o``, ``execute_stage_o``, ``round_stage_o``
     - out
     - Occupancy of each stage (``astage_t``): valid, floating-point,
       pair and words, and in the round stage whether the operation will
       write
   * - ``wb_valid_o``, ``wb_pair_o``, ``wb_words_o``, ``wb_code_o``
     - out
     - Bank write of this cycle, from the write-back register
   * - ``done_valid_o``, ``done_o``
     - out
     - Completion of every operation other than a scrub, in the
       write-back cycle
   * - ``ecc_event_o``, ``ecc_corrected_o``
     - out
     - ECC report of the operation that left the correct stage in the
       previous cycle, and the words it corrected
   * - ``idle_o``
     - out
     - No operation in any stage

Every output comes from a flop or from flops through a few gates, and no
input reaches an output in the same cycle.

Forwarding sources, youngest first, for each word of an operation in the
correct stage:

================================= ==================================================================
Source                            Use
================================= ==================================================================
Execute stage (one ahead)         The value is taken at the start of the execute stage from the
                                  round stage's register. Integer results only
Round stage (two ahead)           The registered integer result
Write-back register (three ahead) The final value, rounded floating-point results included
Written register (four ahead)     The value written in the previous cycle. An operation four behind
                                  the write of its word shares the bank with that write instead of
                                  reading it
Bank                              The corrected read data
================================= ==================================================================

Every source carries the poison of each word with its value. An integer
operation right behind another on the same word therefore takes its
result with no stall.

A floating-point result is final only after rounding in the round stage,
so it is forwarded from the write-back register at the earliest. An
operation waits while an operation on one of its words one stage ahead
is a floating-point operation or it is one itself, and while the
operation two ahead is a floating-point operation. The wait is at most
two cycles. A floating-point operation behind an integer operation one
ahead waits one cycle, because its unpack needs the old value in the
correct stage. The bound cannot be shorter for a floating-point
operation behind another, because the rounded value must reach the
correct stage.

The operation waits in front of the read stage, at the head of its
queue, and is not granted its banks until the floating-point operation
has reached the round stage. It then takes the rounded result from the
write-back register. Because it has read nothing while it waits, it never
holds a stale operand, and operations on other words enter the pipeline
meanwhile.

Poison travels with a forwarded value. An operation that reads or takes a
word with an uncorrectable error returns poison, writes nothing and
passes the poison on, so the word stays uncorrectable in memory. What a
poisoned operation forwards is its own operand, word by word with the
poison of each word, so a 32-bit operation on the good word of a poisoned
64-bit operation still takes a good value and completes. A
compare-and-swap whose compare fails writes nothing, unless its read
corrected a word, in which case it writes the old value back.

The write-back register takes its banks in its own cycle, ahead of every
other requester. A bank path whose grants are registered one cycle before
the bank access reserves them from ``round_stage_o`` instead: when its
``write`` bit is set, the operation in the round stage writes the words
``words`` of ``pair`` in the next cycle, and otherwise nothing is written.

ECC, scrub and fault injection
==============================

After reset every bank is swept to zero with good check bits, one row per
cycle in all banks at once. The sweep takes ``bank_rows`` cycles, and
``init_done_o`` rises in the cycle after the last row is written.

Every word read is decoded one cycle after its bank read and registered.
The errors of plain reads are counted and the lowest faulty bank is
picked from that register in the next cycle, so a read error reaches the
error report three cycles after the read. A single-bit
error is corrected and reported once (``ErrCorrected``, with the
requesting SM and the word's byte offset). An atomic or merge that
corrects a word writes the word back anyway. A load that corrects a word
queues a scrub of it: the scrub enters the atomic pipeline as a fresh
read-modify-write of the word, under the normal hold and forwarding, and
writes the corrected value only if its own read needed correction. It
never writes a value captured by the load, so a store that lands between
the load and the scrub survives. The scrub's own read reports nothing.

An uncorrectable error is reported once (``ErrUncorrected``). A load word
or local lane returns zero data with its poison bit.

``err_o`` carries one report per cycle. Uncorrectable errors go first,
then errors found by the atomic pipeline, corrected errors, and refused
flits and lanes. Its ``extra`` field counts the other errors of the same
cycle that were not reported, and its ``extra_ce`` field the corrected
ECC errors among them. Six bits hold a target's worst cycle, so neither
count saturates. Every faulty word of a
read counts as one error, and a refused flit or local warp counts as one.

While ``ecc_inject_i.armed`` is set after the sweep, the next cycle with
a plain bank write inverts data bit 0 (bits 0 and 1 with ``double_bit``)
of the word written to the lowest-numbered bank with a plain write in
that cycle, and ``ecc_inject_taken_o`` pulses in the cycle after. The
bank is chosen as the writes are loaded into the bank port registers, so
write-backs of the atomic pipeline are never injected. The cycles up to
the one after the pulse are skipped, because the control unit drops the
arm one cycle after the pulse. Without
``ECC`` the pulse is given and the data is left alone.

Responses
=========

Every ordered flit and every own-rank flit gets one response flit:
``RspData`` for loads, atomics and ``ReqTxbarWait``, ``RspAck`` for the
others. The ordered and own-rank slots each keep their responses in
arrival order. The response output (``imd_target_merge``) takes flits from
the ordered slots, the own-rank slots and the bulk acknowledgments into a
queue of four. It also holds the link credits toward the response
router, one per entry of the router's input buffer (``RouterInDepth``).
In every cycle in which it has a flit and a credit it sends the head
flit, and ``rsp_valid_o``, the one-hot ``rsp_dest_o`` and ``rsp_flit_o``
all come from its registers. A credit returned on ``rsp_credit_i`` can
be spent from the next cycle.

Response space
--------------

Each head reserves response space from a pool of its own, so two heads
never take one slot and no head waits on another's pool.

==================== ============================== ================== ==============================
Pool                 Reserved by                    Entries            Module
==================== ============================== ================== ==============================
Ordered slots        Ordered flit head, as a flit   ``RspSlots`` (8)   ``imd_target_rsp``
                     moves up
Own-rank slots       Own-rank flit head, as a flit  ``RspSlots`` (8)   ``imd_target_rsp``
                     moves up
Bulk acknowledgments Bulk head, as the last flit of ``AckDepth`` (4)   ``imd_target_bulk``
                     a copy moves up
Local slots          Warp head, as a warp enters    ``LocalSlots`` (8) ``imd_target_lrsp``
                     its decode register
==================== ============================== ================== ==============================

A flit head keeps the count of free entries of its pool and the index of
its next slot in registers of its own. The count drops at the edge that
ends the cycle of a reservation, so a head that reserves in every cycle
sees the last entry go in the cycle it is taken. The head hands the
reservation, with the response header, to the pool's module from a
register in the next cycle, and that module allocates its slots in the
same order. When a response leaves, the module pulses ``free_o`` in the
next cycle and the head's count rises at the end of that cycle, because
the response output's ready must not reach a head in the same cycle. A
flit's slot is therefore counted as taken from its reservation to two
cycles after its response leaves. The warp head keeps its own count of
free local slots, which drops as a warp enters the decode register and
rises in the cycle after a local response leaves, and it reserves against
that count. The local response module allocates the slot one cycle
later, so its own count is never below the warp head's and it always has
room. A remote load holds its slot for seven cycles, from the cycle it
moves up to the cycle its head counts the slot free again. The ordered
and own-rank pools hold eight slots, so back-to-back loads move up one
per cycle with a slot to spare. The local pool holds eight slots as
well, so a local flood leaves no gaps behind the registered bank data and
crossbar of the local response path.

The response output grants every source while its queue has room for a
flit from each of them, and otherwise one source at a time in turn. Its
grants are registers as well, so a response leaves the slots in the cycle
in which it is complete and appears on ``rsp_flit_o`` in the next. Every
response module drives its outputs from flops. Beside the slots it keeps
an output register loaded from the next state of the slot that drains
next, so the register always equals that slot and costs no cycle.

The bulk queue retires its flits in arrival order. A bulk flit retires
when its plain words are written and its merges and barrier update have
entered the atomic pipeline or the update register. When the last flit
of a copy retires, one ``RspBulkAck`` for that source and copy is queued,
and it leaves only after the bulk operations ahead of it have written
back (see `Bulk updates`_). Every bulk flit from that source has then
written all its words, merges included, and its bytes are counted in its
barrier. The target keeps the first failing status of every source and
copy, sends it in the acknowledgment and clears it.

Local responses
---------------

The local port answers every warp once, in order, with per-lane data,
``poison`` and ``range_err``. A lane past ``SMEM_KIB`` is not accessed and
is reported once per warp with ``ErrRange``. The read lanes of a wave are
given in the cycle in which the banks are read. The banks register the
decoded data of the next cycle, and in the cycle after that the crossbar
gives each lane the word of its bank and writes it into the lane's slot.
The response is driven from the output registers of the slots, so a warp
whose last wave is read in cycle ``T`` can leave in cycle ``T + 3``. The
decode register adds one cycle to a local warp, and the registered
crossbar one more to a local read.

========================= ==========================================================================
Module                    Contents
========================= ==========================================================================
``imd_target_lrsp_slots`` Slot ring, write flags, lane status and poison, and the two-cycle delay of
                          the read lanes
``imd_target_lrsp_lanes`` One per group of eight lanes: the crossbar from every bank to its lanes,
                          their data in every slot and copies of the allocation and drain pointers
========================= ==========================================================================

``local_write_done_o`` pulses once per local-port write, in acceptance
order, in the cycle after its last word or merge is written. Because the
pulses keep acceptance order, a write accepted right behind a read warp
pulses no earlier than four cycles after the last wave of that read. The
pulse does not wait for the response port, so the scope unit can count
local writes as performed.

``idle_o`` is high when the sweep has ended, every queue is empty and no
accepted request is in flight or waiting for its response.

Bank macros
===========

With the define ``IMD_ASAP7_MACROS`` (set by ``make synth`` and
``make pnr``) every bank is one ASAP7 ``fakeram7_2048x39`` macro. At
256 KiB with 32 banks a bank has 2,048 rows and fills the macro. At
64 KiB with 32 banks, the build that ``make pnr`` lays out, a bank has
512 rows of 39 bits. The platform has no macro of that size, so the
bank uses the lowest 512 rows of the same macro and the top two address
bits are tied low.

Four ``fakeram7_128x64`` rows, or a ``fakeram7_256x34`` and a
``fakeram7_256x32`` side by side in two rows, would take less than half
the macro area. Every fake macro of the platform has the same access and
setup times, so a smaller macro gains no time, while those mappings add a
multiplexer after the macro. That multiplexer would sit in the atomic
pipeline's correct stage, which already holds the macro output, the
SECDED correction and the forwarding multiplexer. One macro per bank
also leaves the macro placer 32 blocks instead of 128 and keeps the same
wrapper as the default build. A taped-out 64 KiB build would use a
compiled 512 by 39 macro instead.

Room for later units
====================

The local queue entry carries a kind (``local_kind_e``) with room for the
bulk engine's packet reads.

Testing
=======

``make test-target`` builds the testbench in ``build/target/`` for the
default build and for a 16-bank, 96 KiB build without ECC, and runs every
test on each. To run one test alone, pass its task name to the built
simulator (``+test=test_pipe_pair_grant``). A configuration variable on
the command line builds that configuration alone. The testbench keeps its own memory model, computes
integer atomic results from the instruction definitions and floating-point
results with the host's floating-point arithmetic through DPI-C.

================================= ==================================================================
Test                              What it checks
================================= ==================================================================
``sweep_first_cycle``             Sweep length, no port ready and no credit returned during the
                                  sweep, a local access accepted in the first cycle after it
``loads_stores``                  Loads and stores on the ordered queue, own-rank flits and the
                                  local port
``waves``                         Conflict-free, same-bank and broadcast warps and their wave counts
``partial_writes``                Sub-word stores from every queue, merged in the atomic pipeline
``local_queue_order``             Program order between local-port warps and own-rank flits on one
                                  word
``atomics``                       Every function, 32 and 64 bits, compare-and-swap in both halves,
                                  floating-point functions
``forwarding``                    Dependent chains on one word mixing integer and floating-point
                                  functions, and their throughput
``same_word_across_queues``       Adds from the ordered and local queues on one word return every
                                  value of one serial order
``ecc_scrub_poison``              Injection, correction, one report per error, scrub, poison through
                                  forwarded atomics, repair by a full-word store
``scrub_vs_store``                A store right after a correcting load survives the scrub
``pair_atomicity``                A remote 64-bit store whose high bank is busy against an own-rank
                                  64-bit add on the pair
``bulk_ack_order``                At every acknowledgment, every word of the copy is already in its
                                  bank, and a copy's first error reaches its acknowledgment
``refusals``                      Exited target, foreign cluster, out-of-range sectors and lanes,
                                  unsupported operations
``remote_share``                  Remote bank cycles per 1,000-cycle window under saturating local
                                  reads
``random_backpressure``           Random traffic on every queue with backpressure on both responses
``pipe_fp_then_int``              A floating-point operation, then an integer one on the same word
                                  the next cycle. The integer operation returns the rounded result
                                  and waits at most two cycles
``pipe_held_operand``             Integer add on the low word, FP add on the high word and a 64-bit
                                  add on the pair, back to back. The 64-bit add returns both updated
                                  words
``pipe_poison_forward``           Two integer adds in consecutive cycles on a word with a double-bit
                                  error. Both return poison and the word stays uncorrectable
``pipe_poison_per_word``          A 64-bit add on a pair with a poisoned low word, then a 32-bit add
                                  on the high word the next cycle. The first returns poison and
                                  writes nothing, the second completes
``pipe_same_address_hold``        A local load of a word the cycle after an add on it, from the own
                                  rank in program order and from a remote source at growing
                                  distances. A load granted after the add returns the added value
``pipe_pair_grant``               A remote 64-bit load whose low bank is contended against an
                                  own-rank 64-bit store on the pair. The load returns all old or all
                                  new data, and the pair is seen held back while one bank is free
``pipe_scrub_after_load``         A local load corrects a word and an add reaches the word before
                                  its scrub. The word ends with the add's result, and a later read
                                  finds no error
``pipe_write_back_bank``          An add from the ordered or own-rank queue followed by ordered
                                  stores that write every bank of its sector in other rows, one flit
                                  per cycle. The add's word takes exactly one bank write, and every
                                  word reads back its last value
``msg_bulk_ack_order``            The first flit of a two-flit copy is granted in part under bank
                                  conflicts. The acknowledgment leaves only when both flits are in
                                  the banks
``error_count``                   Three faulty words in one read give one report whose ``extra``
                                  field counts the other two
``local_write_merge``             Remote loads race one local write whose lanes meet on one word,
                                  first two full lanes, then all 32 lanes with random byte enables
                                  and a partial union in every other round. Every load returns the
                                  word before or after the whole write, the word takes exactly one
                                  bank write and at most one merge. Over an uncorrectable word, a
                                  full union repairs it and a partial union poisons every enabling
                                  lane
``txbar_basic``                   Own expect, waits that park, finish at once or fail with
                                  ``StRange`` and ``StAlign``, remote and own stores with
                                  ``txbar_en``, an arrive that flips, then a two-packet bulk copy
                                  that counts into the next phase with at most one update per packet
``txbar_combine``                 Four ordered store flits in one 128-byte block make one update,
                                  and eight own-rank flits in two blocks make two to four. The
                                  expect that follows completes the phase
``txbar_wake_many``               Five warps on one barrier complete in one beat under backpressure
                                  while a waiter on another barrier stays parked, then a second
                                  phase with waits and arrives in the local queue
``txbar_poison``                  An arrive on a barrier with a double-bit error writes nothing, is
                                  reported, and wakes both parked warps with ``StPoison``. A later
                                  wait completes with ``StPoison``. Without ``ECC`` the barrier
                                  completes normally
``txbar_bulk_rate``               Sixteen packets with and without a barrier on the banks of each
                                  packet's first flit. At 32 banks the counted copy runs at 90% or
                                  more of the uncounted one, with at least one update per packet and
                                  at most one per flit, and at its acknowledgment every data word
                                  and the barrier are in the banks. Then the same copy beside
                                  ordered stores counted into the barrier and ordered atomics, with
                                  every counted word in the banks when the wait wakes, and a copy
                                  onto a poisoned barrier
``local_write_done``              One completion pulse per local write under response backpressure,
                                  with merged lanes and lanes out of range
``reset_mid_traffic``             Reset during traffic, then zero memory and the first access after
                                  the sweep
``pipe_cas_local_store``          A remote CAS and a local-port store to one word, presented at
                                  their ports in the same cycle and up to 2 cycles apart either way,
                                  with a compare that matches the old value, the stored value or
                                  neither, and a full or partial store. The CAS's old value and the
                                  word that remains must both come from one serial order of the two
``pipe_correct_then_store``       A load corrects a single-bit error in a word and a store to the
                                  word follows at once or up to 2 cycles later, on the ordered
                                  queue, as own-rank flits, on the local port and across the local
                                  queue. Reads on every path return the stored data, and no error is
                                  reported for the word after the load's own report
``pipe_atomic_then_writes``       An atomic (integer and floating-point, 32 and 64 bits, remote and
                                  own-rank) followed by plain writes to other rows of its bank in
                                  every cycle for at least ten cycles, and in a second variant a
                                  write to the atomic's word 1 to 8 cycles after it. Every write
                                  lands, and the atomic's word ends with its result or the later
                                  write
``pipe_pools_full``               Ordered, own-rank, copy-acknowledgment and local response pools
                                  filled to two below, one below and exactly their size with no
                                  response credit returned and ``lmem_rsp_ready_i`` low, then one
                                  more request on every queue in the same cycle and more behind it.
                                  Once backpressure lifts, at once or at random, every flit, warp
                                  and copy gets exactly one response with the model's data. Then
                                  each pool is filled in turn to its size while the others are two
                                  below, and each in turn to one below while the others are full,
                                  behind a merge queue already full of responses. Three stores are
                                  offered on every head in the same cycle. After 100 cycles the
                                  banks must hold exactly the stores whose heads had a free slot in
                                  their own pool, the local queue stopping at its first entry that
                                  has none, and the ordered and bulk credits must match. Every
                                  request then gets exactly one response
``pipe_warp_partial``             Local warps with one lane per bank in shuffled lane order, reads
                                  and writes, while ordered and bulk flits take the low half of the
                                  banks at a remote share of 16/16. The warps must take longer than
                                  alone, and every lane returns its own word's data in lane order
``pipe_int_then_fp``              A remote exchange of 2.0 and an own-rank FP add of 1.0 on a word
                                  holding 1.0, the second offered 6 cycles before to 6 cycles after
                                  the first, with the queues both ways round. Both returned values
                                  and the word match one serial order, and each order is seen
``pipe_fp_then_int_offsets``      An FP add whose sum rounds up and an integer add of 1 on its word
                                  from the other queue, swept in the same way. When the FP add goes
                                  first, the integer add returns the rounded sum and the word ends
                                  one above it
``pipe_cas_after_cas``            A remote CAS of 0 to 3, then a remote CAS of 0 to 5 on the word 1
                                  to 8 cycles later, with stores of 2 to the following rows of its
                                  bank offered one per cycle around them, from the local port and
                                  from the own rank. The second CAS returns 3, the word ends 3 and
                                  every store lands
``pipe_park_wake_same_cycle``     On a barrier with two arrivals pending, an own-rank arrive, a wait
                                  on the phase 1 or 2 cycles later and a remote arrive 3 cycles
                                  before to 10 cycles after the own one. The wait completes once
                                  with ``StOk`` within 400 cycles, the phase flips, and the sweep
                                  reaches both a parked and an unparked wait
``pipe_scrub_then_store_offsets`` A remote load of a pair corrects one word, and a store of 2 to the
                                  word follows 1 to 8 cycles later from the ordered queue, the own
                                  rank and the local port. A racing load returns the word before or
                                  after the store, with a correction report only before it. The word
                                  ends 2, and a later read finds no error
================================= ==================================================================

Synthesis
=========

``make synth`` synthesizes the target of the default build as its parts,
each alone as ``make synth-UNIT`` does, where ``UNIT`` is the part's name
in ``syn/config.mk``, and times each with the port budgets of
``syn/imd.sdc``, the grant loop split below included. Every submodule
carries the ``keep_hierarchy`` attribute, on its module or on its
instance in ``imd_target``, so that ABC maps each one on its own. Mapped
as one flat module, the target does not finish in ABC, and
``make synth-target`` takes more than an hour. The warp head is split
further, because it holds most of the target's logic: the load decode
with its decode register, the head register, and four bank offer parts
of a quarter of the banks each, in which the lane pick of each bank is
one module per bank.

Note that ABC sees the ports of a kept module as free inputs and
outputs, so a path that crosses modules (a head's bank request through
the arbiter to a bank port, for example) is optimized in pieces.

Every part drives its outputs from its own flops and has no path from an
input to an output, except the arbiter. Each part needs 190 ps of slack
before placement. The table gives the default build (16 SMs, 32 banks)
at the slow corner. The rows of the warp parts are from
``make synth-UNIT``, and the other rows from ``make synth``.

======================= ====== ====== ====== =======================================================
Part                    Per    Cells  Slack  Worst path
                        target        (ps)
======================= ====== ====== ====== =======================================================
``target_banks``        1      17,878 +157.0 a bank macro's read data to ``rdata_o``
``target_core``         1      12,052 -34.1  ``plain_grant_i`` to a bank port register, under the
                                             split
``target_ingress``      1      44,010 +203.2 the accept register to ``own_ready_o``
``target_flit_ordered`` 1      8,335  -364.2 ``op_grant_i`` through the next operation to the
                                             operation offer register, under the split
``target_flit_bulk``    1      8,386  -505.3 ``op_grant_i`` to the operation offer register, under
                                             the split
``target_flit_own``     1      8,335  -364.2 ``op_grant_i`` through the next operation to the
                                             operation offer register, under the split
``target_rsp_ordered``  1      24,105 +199.0 the slot ring's drain flag to ``rsp_valid_o``
``target_rsp_own``      1      25,849 +202.4 the slot ring's count to ``empty_o``
``target_bulk``         1      3,016  +237.2 the count of reserved acknowledgments to ``empty_o``
``target_merge``        1      10,899 +277.0 the destination register to ``rsp_dest_o``
``target_lrsp_slots``   1      14,977 +201.4 the slot ring's report flag to ``write_done_o``
``target_lrsp_lanes``   4      21,955 +277.0 the data output register to ``data_o``
``atomic``              1      12,661 +214.0 the correct stage's valid to ``correct_stage_o``
``txbar``               1      9,537  +7.3   the head's phase register to ``op_o``, an offer due by
                                             7%
``target_warp_load``    1      54,534 +251.1 a decode register flop to ``entry_pending_o``
``target_warp_head``    1      27,450 -265.4 ``plain_grant_i`` to the merge's operation offer
                                             register, under the split
``target_warp_picks``   4      44,875 -127.7 ``plain_grant_i`` to an offer lane register, under the
                                             split
``target_arb``          1      9,704  +80.5  ``plain_banks_i`` of the local queue through its grant,
                                             ahead of a remote operation, and the operation's bank
                                             test to ``plain_grant_o``, under the split
======================= ====== ====== ====== =======================================================

The whole warp head (``make synth-target_warp``) maps to 263,769 cells.

The read data of a bank leaves ``imd_target_banks`` straight from its
macro, because the atomic pipeline's correct stage takes the raw codes in
the cycle after the read. The macro's clock-to-output time is 218 ps, so
this port cannot reach 190 ps of slack without a register there, which
would add a cycle to every atomic. Every other output of the banks leaves
from a register: the decoded words and their poison one cycle after the
macro's output, and the error events and counts one cycle later.

Every output of the three warp parts comes from a flop, and none has a
path from an input. The load decode compares each pair of lanes once
(496 word compares). The leader of each word, the lowest eligible lane of
each bank and the lowest partial-word leader are one-hot picks with a
prefix OR of logarithmic depth, and every selection by a one-hot pick is
an AND-OR. The byte merge of a write is still a one-hot selection of up
to 32 lanes for every byte of every leader, and it is most of the load
decode.

Grant loop budget
-----------------

The offer, grant and bank stages form one loop through three parts. The
offer registers of the heads feed the arbiter, and its grants load the
bank port registers in ``imd_target_core`` and clear the granted words
in the heads in the same cycle. The loop therefore crosses two part
boundaries in one period and cannot keep 20% of the period for outputs
and 70% for inputs at both. ``syn/imd.sdc`` names its ports and gives
them the split below, with a tenth of the period for the wires at each
crossing. Every other port keeps the general rule.

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Ports
     - Parts
     - Time after the edge
   * - Offers: ``plain_banks_o``, ``pair_banks_o``, ``plain_write_o``,
       ``row_o`` or ``rows_o``, ``write_code_o``, ``op_valid_o``,
       ``op_o``, ``scrub_valid_o``, ``scrub_op_o``
     - flit and warp heads, barrier engine, core
     - due by 7% (131.25 ps)
   * - Offers taken: ``op_valid_i``, ``op_i``, ``plain_banks_i``,
       ``pair_banks_i``, and the core's ``plain_write_i``,
       ``plain_rows_i`` and ``plain_code_i``
     - arbiter, core
     - usable from 17% (318.75 ps)
   * - Grants: ``op_grant_o``, ``plain_grant_o``, ``op_read_banks_o``
     - arbiter
     - due by 63% (1,181.25 ps)
   * - Grants taken: ``plain_grant_i``, ``op_grant_i``,
       ``op_read_banks_i``, ``scrub_grant_i``
     - flit and warp heads, barrier engine, core
     - usable from 73% (1,368.75 ps)
   * - Entering operation: ``enter_o``, ``enter_op_o``
     - arbiter
     - due by 70% (1,312.5 ps)
   * - Entering operation taken: the core's ``op_grant_i`` and ``op_i``
     - core
     - usable from 80% (1,500 ps)

The entering operation only loads the core's register of the operation
reading its banks and selects the row of its bank ports, so it is due
later than the grants. The round stage's write flag (``wb_next_i``)
keeps the general rule, because the arbiter decodes the write-back banks
from its own stage copies.

The split follows the measured logic. The flit head's operation offer,
which comes from flops, arrives at 122 ps
(``make synth-target_flit_ordered``), so offers are due by 7%. The
arbiter takes 782 ps from its offers to its grants
(``make synth-target_arb``), the core 477 ps from its grants to its bank
port registers (``make synth-target_core``), and the ordered flit head
870 ps from its grants to its registers, setup included
(``make synth-target_flit_ordered``). The split gives the core its logic
and the arbiter the rest of the loop. With the offer, the wires at both
crossings, the arbiter and a flit head, the loop needs about 2.2 ns, so
no split of 1.875 ns gives every part its logic, and the heads miss it as
the table above shows. Shortening the loop needs the heads to decide
their next offer without this cycle's grant, for example from a second
registered offer per head.

Only the whole target times the loop in one piece. The target is laid
out as its parts, as Synthesis, layout and netlist tests describes.

Known limitations
=================

* The target reports at most one error per cycle. The others of that
  cycle are only counted in ``extra``, without their addresses.
* At most one scrub is queued per cycle, and the scrub queue holds two.
  A corrected word that finds no room is not scrubbed, and its next read
  corrects and reports it again.
* The local queue serves one entry at a time, so a warp whose lanes lost
  banks to remote traffic leaves the other banks idle in its next wave.
* An operation is held behind a floating-point operation on the same
  bank pair and word position, whatever its row, and the write-back
  reserves its banks whether or not it writes. Both cost a bank or an
  operation slot only in the cycles around such an operation.
* An own-rank flit or a wait behind a local warp starts one cycle after
  the warp retires, because the local queue sees the warp head's busy
  flag from its register.
