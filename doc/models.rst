Protocol models
===============

Two Murphi models check the protocol rules of the fabric at the smallest size
where requests collide. The message model (``model/imd_msg.m``) follows
requests, acknowledgments, releases, transaction barriers and block exit
across three SMs. The pipeline model (``model/imd_atomic_pipe.m``) follows the
target's bank path (offer, grant and bank stages) and the five-stage atomic
unit cycle by cycle on one 8-byte pair and one more row of a bank. Each model
compares the design against a reference it keeps beside it. Each rule of the
message model can be turned off by a constant at the top of the model, and
each rule of the pipeline model is broken in a copy that the run script makes
with ``sed`` from the lines marked ``fault:``, to show the failure it
prevents.

Running the models
------------------

Run ``make model`` from the top of the repository. The target installs the
``rumur`` package when it is missing, generates each verifier, compiles it with
``-O2 -mcx16`` and runs it with a limit of 300 seconds. It first checks both
models with every rule in force. Such a run passes when it explores every
state with no error and reaches every cover point. It then checks each model
once more for every rule, with that rule turned off or its fault applied, and
such a run passes only when the model reports the failure that the rule
prevents. The two models run side by side with two verifier threads each, and
the checks of single rules then run with one thread each, up to
``MODEL_JOBS`` at a time. The target prints the states, time and result of
each run, ends with a count of passed and failed runs, and exits non-zero on
any failure or on a run that did not finish.

=====================  =======================================================
Variable               Effect
=====================  =======================================================
``MODEL_BUILD``        Build folder for the generated verifiers and their logs
                       (default ``build/model``)
``MODEL_TIME_LIMIT``   Limit per run in seconds (default 300)
``MODEL_JOBS``         Checks of single rules run at once, 1 to 4 (default 4)
=====================  =======================================================

The log of every run, with the error trace of a failing run, is left in the
build folder under the run's name.

Message model
-------------

The model holds three SMs. The memory of each SM has two addresses: a data
line A of two 32-byte sectors and a barrier word B. Each SM runs one fixed
program, and the model explores every order in which the programs, the
network and the targets can move.

====  ========================================================================
SM    Program
====  ========================================================================
0     ``dsm.st`` to sector 0 of A on SM 2, ``st.shared`` to its own A,
      ``fence.rel`` at block scope, ``fence.rel.cluster``, ``st.shared`` of
      the copy source, a two-flit multicast copy of its A to SMs 1 and 2 with
      a barrier offset to B, ``dsm.atom.cas`` on SM 1, ``fence.rel.cluster``,
      exit
1     ``txbar.arrive`` on B of SM 2, exit
2     ``txbar.expect`` of the copy's bytes on its own B, ``txbar.wait`` on
      phase 0, a load of A that must see the copy's data, exit
====  ========================================================================

Each source has one flit register per channel in front of the router. Each
target has an ordered queue, a bulk queue and a local queue of two entries
each. The local queue takes the local port, own-rank operations and the bulk
engine's packet reads. The two bulk-queue entries may write in either order,
as bank replay allows. Responses return through one queue per source. The
scope unit keeps one counter per destination and epoch. The barrier holds
pending arrivals (two per phase), signed pending bytes, the phase and a
poison flag. SM 2's barrier word can take one uncorrectable error while its
wait is outstanding.

The model checks these properties.

=========================================  ===================================
Property                                   How it is checked
=========================================  ===================================
No flit is lost or duplicated, and order   The target checks the tag of every
holds per source, destination and channel  ordered flit against the last one
                                           from that source and the index of
                                           every bulk flit against the next
                                           one expected. Once every block has
                                           exited, every request has been
                                           served.
Every acknowledgment counter equals the    Invariant, counted from the flits,
writes still in flight                     queue entries, responses and copies
No barrier phase completes with bytes      Assertion at every phase flip
pending
No release completes while an earlier      Assertion at every release, against
write of its scope is unacknowledged       the program order
A message that a state does not expect is  Assertions on every response, bulk
an error                                   acknowledgment, wake and bulk read
Every parked wait is woken or poisoned     Liveness
Every block exits                          Liveness
No deadlock                                Every state other than the one
                                           where all blocks have exited has a
                                           move
=========================================  ===================================

A liveness property in rumur means that from every reachable state some state
that satisfies it can still be reached. It finds a wait that can never be
woken, but not one that an unfair schedule could starve forever.

Eleven cover points make sure that the runs reach the cases that matter. They
include a block release completing while a remote store is in flight, bytes
landing before the expect, bank replay writing the later bulk flit first, a
wait parking and then returning both normally and with poison, an exiting SM
holding a CAS at its source, and a CAS that completes at a live target as
well as one that fails at an exited target.

Pipeline model
--------------

The model follows the target's bank path cycle by cycle:
three registered stages in front of the banks and a five-stage atomic
pipeline. It holds one target with three words: an aligned
8-byte pair in banks 0 and 1 (words 0 and 1) and a word in another row of
bank 0 (word 2). Requests enter behind a remote (ordered) head and a local
head. Each of these heads has two offer slots, and one more entry waits
behind them. A counted bulk flit enters the bulk head, which hands its count
to the bulk update register. A load that corrects a single-bit error fills
the scrub queue through the read decode. The scrub queue and the update
register are operation sources with one slot each. Every stage works from the
registers of the cycle before.

=========  ===============================================================
Stage      Work
=========  ===============================================================
Offer      Each slot registers what it asks for in the next cycle from the
           head's own registers and the grant register: its plain words
           after the same-address hold and the pair rule, or its one
           operation with its words and its wait mask. An entry that moves
           into a free slot is offered from the next cycle.
Grant      The arbiter reads only the offer registers, its own record of
           last cycle's grants (the bank port registers and P1) and the
           round-and-encode register P4. Grants load the bank port
           registers in the same cycle. The heads see the grants one cycle
           later, mark the granted words and free a slot in the cycle after
           its entry's last grant.
Bank       Each macro is driven by the write-back register P5 where P5
           writes it, and otherwise by its bank port register, so a grant
           drives its bank in the next cycle. Read data reaches the read
           decode and P2 one cycle later.
P1         The operation's bank port register, which performs its read.
P2         Correction and the forwarding multiplexer.
P3         Execute. An integer operation takes the result one ahead at its
           input.
P4         Rounding and ECC encode. An FP result is final only at its end.
P5         The write-back register, which drives the macro. Waits park and
           flips wake here.
=========  ===============================================================

Every grant that is legal and leaves no requester out is explored, so every
order of the work-conserving arbiter, the remote share included, is a subset
of what the model checks. One operation enters per cycle, with all its banks.

For each word of an operation, the youngest older operation on that word
gives the operand. Distance is counted in cycles between the two grants.

==========  ===================  ===================  =======================
Distance    Taken in             From                 When
==========  ===================  ===================  =======================
1           P3, at its input     P4 result register   Integer result and
                                                      integer consumer only
2           P2 multiplexer       P4 result register   Integer result only
3           P2 multiplexer       P5 (write-back)      Any result, FP rounded
4           Never                The reservation      Cannot happen
                                 keeps the grant off
                                 the bank
5 or more   P2                   The corrected read   Always
==========  ===================  ===================  =======================

A poisoned source gives its own operand word with that word's poison instead
of its result.

Values are two bits wide. An integer add adds one and an FP add adds two,
modulo four, and an FP result taken before rounding is wrong. A CAS swaps in 3
when the word is 0, and a 32-bit store writes 2. The 64-bit add carries from
the low word into the high word. A barrier keeps its pending count in the low
word and its phase in the high word, and an arrive and a bulk byte update
each take one off the count.

Four mixes start from reset.

==========  ==================================================================
Mix         Operations and fault
==========  ==================================================================
Forwarding  Three operations from either head: 32-bit integer add and FP add
            on either word, CAS on the low word, 64-bit add. One uncorrectable
            error on the low word
Hold        Four requests. Remote: CAS and store on word 0, store to word 2.
            Local: CAS, load and store on word 0, store to word 2
Scrub and   Four requests. Remote: store to word 0, 64-bit load and store.
pair        Local: load and store on word 0, 64-bit load. One single-bit
            error on either word of the pair
Barrier     Four requests: arrives from either head, waits on phase 0 from
            the local head, counted bulk flits. One uncorrectable error on
            either word
==========  ==================================================================

The reference serializes each plain access in its bank cycle and each
operation in execute, where its operand is final. It checks every load and
every operand, with poison, against the serial order as it happens, so no
plain access to an operation's word may take effect between the operation's
read and its write-back. The model also checks these properties.

=========================================  ===================================
Property                                   How it is checked
=========================================  ===================================
Each source's accesses take effect in      Tag of every bank access and
program order                              operation read against the last
                                           one of its source
No word is granted twice                   When a head sees a grant, the slot
                                           must still hold the granted tag and
                                           the word must not be marked yet
No macro is driven by the write-back and   Assertion in every bank cycle
a bank port in one cycle
A barrier update wakes exactly the waits   Assertion at every flip and poison
that the serial order parks                wake
Memory and parked waits match the          Invariant
reference whenever the target is idle
Every request is served                    A cycle that grants nothing while
                                           an entry waits and nothing is in
                                           flight (bank ports, P1 to P5, read
                                           decode) may occur only once in a
                                           row. It is an error the second time
=========================================  ===================================

The progress check replaces the liveness property of the earlier model. Its
proof took more than twice as long as the search itself. With nothing in
flight, every waiting entry is offered without a hold in the next cycle,
except a scrub queued in the cycle before, so a second such cycle is a
deadlock. Because the number of requests is bounded, every run ends in such a
cycle or in the idle state, and the check finds every state from which the
target cannot drain.

Twenty-one cover points make sure that every forwarding distance, the
rounded FP result at distance three, an FP operation two behind an integer
one, a 64-bit operation taking its words from two operations, an operation
waiting for an FP result, poison forwarding, a load and an
atomic on its word in one head's two slots, both heads holding a plain access
and then an atomic on one word, the removal of last cycle's grants, a second
entry offered while its head has yet to see the first one's grant, the
refusal, a plain access meeting the write-back reservation, the pair, a scrub
meeting a store, parking, waking by a flip, by a bulk update and by poison,
and a bulk head waiting for its update register are reached.

Bank path rules
---------------

These are the rules of the bank path with the late grant, which the
target's RTL does not have yet: in the RTL the heads still clear their
granted words in the grant cycle and offer one entry each, and the hold
also reads the operation sources' offer registers. The model checks the
rules together, and ``make model`` shows the failure of each marked one on a
faulty copy.

*Late grant* (fault ``no_grant_removal``). The heads see their grants one
cycle late, from the grant register, so an offer decided in the grant cycle
still shows the words just granted. The arbiter removes last cycle's grants
from the offers it reads. Without the removal, an atomic offered alone is
granted in two cycles in a row and performed twice.

*Offer slots* (fault ``second_before_first``). Each head has two slots, each
holding one entry and its tag until the cycle after the entry's last grant.
Entries never move between slots. The older entry is the first. The arbiter
considers the second only when the first has no word left once last cycle's
grants are removed, counting held words as left. If the second is considered
as soon as the first offers nothing, a load held by an atomic in the pipeline
is overtaken by the store behind it.

*Same-address hold* (fault ``hold_reads_offer``, design review 23). A plain
access to word w is not offered in the next cycle while w is touched by P1
(an operation's read in its bank port register), P2, P3 or P4. The hold never
reads an offer slot. If it does, a load followed in its own queue by an
atomic on its word is held by that atomic, which waits for the load, and the
queue stops. P5 is not compared, because an access offered in the next cycle
drives its macro after P5's write.

*Refusal* (fault ``no_refusal``, design review 23). In the cycle after it
grants an operation, the arbiter grants no plain access on that operation's
banks. A plain offer in that cycle was decided before P1 showed the
operation. Without the refusal, a store offered beside a CAS on its word is
granted right behind it and lands between the CAS's read and its write-back.

*Bank port timing* (fault ``late_bank_port``, design review 24). The bank
port registers are loaded in the grant cycle. If they are loaded one cycle
later, with the hold extended by that cycle, every access drives its macro
two cycles after its grant, while the reservation below still works one cycle
ahead, and an access granted four cycles after an atomic on its bank meets the
atomic's write-back on the macro.

*Write-back reservation* (fault ``reserve_from_execute``, design review 20).
In cycle t the arbiter grants no bank, to a plain access or to an operation's
read, that the operation in P4 touches in cycle t, poisoned or not, because
P5 drives those macros in t+1, when the bank port loaded in t does. Taken from
P3 instead, a grant in the next cycle meets the write-back on the macro.

*Forwarding.* The table above. The multiplexer in P2 picks P4 over P5 over
the corrected read, and the P3 input then replaces a word that the P4
operation also touches. An FP operation takes nothing at the P3 input,
because its alignment in P2 needs the final operand.

*FP waits* (faults ``fp_wait_no_p1`` and ``fp_wait_no_mask``, design review
15 and 17). Both are decided from flops.

#. An operation is not offered while an FP operation on one of its words is
   in P1, that is, was granted in the cycle before.
#. When an operation is offered, its offer register also gets a mask of the
   operation sources whose offer registers hold an operation on one of its
   words, where either of the two is FP. The other slot of its own head is
   among them. The arbiter does not grant it in a cycle right after it granted
   a source in the mask, which it reads from P1.

So an operation behind an FP operation on its word is granted three cycles
after it at the earliest and takes the rounded result from P5. An FP
operation behind an integer operation is granted two cycles after it at the
earliest and takes the result in P2. An integer operation behind an integer
operation never waits.

*Scrub* (fault ``scrub_captured``, design review 19). The scrub queue is an
operation source like the others. A load's bank read in cycle t reaches the
read decode in t+1, the scrub is queued at the end of t+1 and offered in t+3.
It reads the word again and writes back its own corrected read, under the hold
and forwarding. Writing back the value the load captured loses a store that
lands in between.

*Bulk update register.* The flit that closes a run retires and hands its count
to the register when the register is free, and otherwise waits. The register
frees in the cycle after its grant, like a slot.

*Pair rule.* Both words of an aligned pair are granted together to a plain
access of a flit, as before.

*Poison* (faults ``no_poison_forward`` and ``poison_whole_op``, design
review 6), *waits and wakes* (fault ``wake_at_execute``) follow the rules
below, unchanged.

Rules the design follows
------------------------

These rules were chosen while writing the models. The specification states
each of them, and each run with a rule turned off shows its failure.

Messages:

#. A release flips into an epoch only when every counter of that epoch is
   zero, and completes when the counters of the epoch it left are zero for its
   scope.
#. Writes accepted on the local port and own-rank operations, barrier
   operations included, count against the own rank until the target has
   performed them.
#. A bulk copy counts once against each destination, from its issue until
   that destination's acknowledgment.
#. The target retires its bulk queue in order and sends a copy's
   acknowledgment when the copy's last flit retires, so every earlier flit of
   that copy has written.
#. A byte count reaches the barrier only after the write of its data is done.
#. The bulk engine reads its source through the local queue.
#. An uncorrectable error found on a barrier word wakes every wait parked on
   it with poison.
#. Block exit: once the node is quiet, every source holds new ordered requests
   and every copy not yet begun toward the exiting SM. A copy counts as begun
   once its first packet has been sent, and a held multicast is held whole.
   The target becomes exited when every source has nothing outstanding toward
   it and its ingress queues are empty. The held requests are then released
   and fail with the exited-rank status. Exiting as soon as the target's
   ingress queues are empty is not enough, because a request can still be in
   the router.

Atomic pipeline, besides the bank path rules above:

#. A poisoned operation returns poison and writes nothing. Its forwarded
   value is its own operand, word by word with that word's poison, so a
   32-bit operation on the good word of a poisoned 64-bit operation still
   succeeds (faults ``no_poison_forward`` and ``poison_whole_op``).
#. A load that corrects a single-bit error queues a scrub. A request that
   finds the scrub queue full is dropped, because the next read of the word
   requests it again.
#. Waits park and flips wake at write-back, in pipeline order (fault
   ``wake_at_execute``).
#. Any barrier operation that finds its barrier poisoned wakes every wait
   parked on it with poison.

The rule of the first release that kept loading a held operand in the
correct stage is gone, because no operation waits inside the pipeline any
more: it waits at its source before it reads.

What the models leave out
-------------------------

Message model:

- Each SM runs one warp, and at most one release is pending per SM. Releases
  pending at once, device scope, acquires, loads other than the final check
  and the cluster barrier are not modeled.
- The router is one flit register per source and channel in front of each
  target queue, so its ordering is assumed. A multicast forks when every
  destination has room. Credit holding and the rule for two overlapping
  multicasts are left to the router's own testbench.
- The ordered queue is served from its head. Overlap of different words
  changes no counted quantity.
- The barrier sees one phase, and byte combining is left out.
- SMs 1 and 2 start once SM 0's first two releases are done, because those
  releases touch none of their state. Without this cut the run passed ten
  million states without finishing.
- An uncorrectable error on the barrier word wakes the parked wait at once.
  In the design the wake comes with the next barrier operation that reads the
  word, and the arrivals or bytes still due to the phase make sure one does.
- The atomic pipeline is one step here, since the pipeline model covers it.
  Range errors, the error log and the watchdog are not modeled.

Pipeline model:

- One pair of words and one more row of bank 0, two queue heads with two
  offer slots and one entry behind each, the bulk head, and three or four
  requests per run with one fault. The hold mix was cut from five requests to
  four, and the forwarding mix to three, to keep the run within the limit.
- The scrub queue and the bulk update register have one slot each, and the
  bulk channel and own-rank flit heads are not modeled apart from the bulk
  update register. An entry moves into a slot one at a time.
- The warp head is one 32-bit or 64-bit access in a slot. Waves, lanes that
  share a word, the second candidate of each bank and merges are not
  modeled, nor are data words of bulk flits, so the update register's choice
  of cycles clear of the data banks and its hold of bulk words on its pair
  are left to the target's tests.
- Minimum, maximum, logic, exchange, packed 16-bit adds and sub-word merges
  are left out. They use the same forwarding paths as the integer add or the
  FP add. A CAS whose compare fails writes its old value back, where the
  design writes nothing, which only adds writes.
- Only grants that leave no requester out are explored. An arbiter that
  leaves a bank idle while an operation waits for its partner bank only
  delays requests, as late arrivals do.
- An uncorrectable error is injected only into a word that no operation has
  read and not yet written back, because the serial order has no place for
  it otherwise.
- Values are checked word by word. A torn 64-bit load is not detected, so
  the pair rule is left to ``pipe_pair_grant``.
- The transaction barrier is reduced to a count and a phase. Expect, byte
  counts of ordered flits and byte combining are the same 64-bit
  read-modify-write. Response slots, the remote deficit, the error report and
  the bulk acknowledgment are not modeled.
- The one-shot ECC injection from APB is not modeled. Its rule (taken by the
  write whose entry enters its slot, spent when its head sees that write's
  grant) is left to the target's tests.

Results
-------

Measured with ``make model`` on a shared development machine (Intel Xeon,
rumur 2025.02.02, two verifier threads per model, the two models side by
side, then four checks of single rules at a time), over two runs. The times
include generating and compiling the verifier, and they vary with the load on
the machine.

=============================  ===========  ==========  ===========  ==========
Run                            State size   States      Time         Result
=============================  ===========  ==========  ===========  ==========
Message model                  842 bits     569,179     45 to 73 s   No error
Pipeline model                 531 bits     714,527     39 to 67 s   No error
=============================  ===========  ==========  ===========  ==========

Every run with one rule turned off or its fault applied failed as expected.
The twelve faulty copies of the pipeline model failed after 3,490 to 178,637
states, within 60 seconds each. The run without the poison wake explores
every state of the message model to show the liveness failure and takes up to
171 seconds. The whole target took 2 minutes 43 seconds and 4 minutes 9
seconds.

Test cases from counterexamples
-------------------------------

Each counterexample became one of these test cases. The owning unit's tests
should contain each case under its name.

=============================  =======  ============================================  ============================================
Test                           Unit     Stimulus                                      Expected outcome
=============================  =======  ============================================  ============================================
``msg_epoch_reentry``          Scope    SM 0 stores to rank 2 while rank 2 is held    The cluster release completes only after the
                                        off, then issues ``st.shared``, a block       store to rank 2 is acknowledged
                                        release and a cluster release
``msg_local_write_release``    Scope    ``st.shared`` held in the local queue by      The release completes only after the local
                                        bank conflicts, then a block release          write is performed
``msg_bulk_release``           Scope    Multicast copy to ranks 1 and 2, then a       The release completes only after both bulk
                                        cluster release                               acknowledgments
``msg_bulk_ack_order``         Target   Two-flit copy whose first flit replays on a   The bulk acknowledgment leaves only after
                                        bank conflict while its last flit writes      both flits are written
``msg_bytes_after_write``      Txbar    Copy flit with a barrier offset whose write   The phase flips only after the data write
                                        is held by bank conflicts, with the expect
                                        and arrivals already in
``msg_bulk_read_after_store``  Target   ``st.shared`` to a buffer, then a bulk copy   The destination receives the stored data
                                        of that buffer with no fence between
``msg_poison_wakes_wait``      Txbar    Parked ``txbar.wait``, then an injected       The wait completes with poison, and a later
                                        double-bit error on the barrier word          arrive returns an error
``msg_exit_cas_in_flight``     Control  Rank 1 requests exit while a CAS from SM 0    Exit is acknowledged only after the CAS is
                                        to rank 1 is in the router and SM 0's         answered. The CAS either succeeds or fails
                                        multicast to ranks 1 and 2 has not begun      with exited rank. Rank 1's share of the copy
                                                                                      is written whole or fails whole with one
                                                                                      acknowledgment, and rank 2 gets its data
``pipe_fp_then_int``           Atomic   FP add and integer add on one word offered    The integer add is granted three cycles
                                        in one cycle from two heads, the FP add       after the FP add, returns the rounded FP
                                        granted first                                 result, and the word ends one higher
``pipe_held_operand``          Atomic   Integer add on the low word, FP add on the    The 64-bit add returns both updated words,
                                        high word and a 64-bit add on the pair in     and memory holds its result
                                        three consecutive cycles
``pipe_poison_forward``        Atomic   Double-bit error on a word, then two integer  Both return poison, and the word stays
                                        adds on it in consecutive cycles              uncorrectable
``pipe_poison_per_word``       Atomic   Double-bit error on the low word, then a      The 64-bit add returns poison and writes
                                        64-bit add and the next cycle an integer add  nothing. The add on the high word returns
                                        on the high word                              its old value and writes old plus one
``pipe_same_address_hold``     Target   Remote integer add on a word, then a local    The load waits for the write-back and
                                        load of it the next cycle                     returns the added value
``pipe_pair_grant``            Target   Remote 64-bit load and local 64-bit store on  The load returns all old or all new data
                                        one pair, the load seeing a conflict on its
                                        low bank
``pipe_scrub_after_load``      Target   Single-bit error on a word, a local load of   The word ends with the add's result and good
                                        it, then a remote integer add on it before    ECC
                                        the scrub
``pipe_park_wake_same_cycle``  Txbar    Barrier with two arrivals pending: arrive,    The wait is woken by the second arrive's
                                        wait and arrive in consecutive cycles         phase flip
``pipe_cas_store_same_cycle``  Target   Word at 0. A remote CAS of 0 to 3 and a       The CAS returns 0 and the word ends 2, or
                                        local store of 2 reach their heads in one     the CAS returns 2 and fails. A CAS that
                                        cycle, and the CAS wins the bank (reviews 18  returns 0 with the word at 3 lost the store
                                        and 23)
``pipe_int_then_fp``           Atomic   Integer add and FP add on one word offered    The FP add is granted two cycles after the
                                        in one cycle from two heads, the integer add  integer add and adds to its result
                                        granted first
``pipe_scrub_then_store``      Target   Single-bit error on a word, a load of it,     The word ends with the stored value and good
                                        and a store to it granted two cycles after    ECC
                                        the load, on each queue (review 19)
``pipe_writeback_bank``        Target   An atomic on a word, then a plain write to    Every write lands, no write is granted for
                                        another row of its bank offered in every      the cycle of the write-back, and the second
                                        following cycle, and a second atomic on the   atomic returns the first one's result
                                        word offered four cycles after the first
                                        (reviews 20 and 24)
``pipe_load_then_atomic``      Target   Word at 0. A remote CAS of 0 to 3 on the      The load returns 3, the local CAS returns 3
                                        word and a local load of it reach their       and fails, and the local queue goes on to
                                        heads in one cycle, the CAS wins the bank,    its next entry
                                        and a local CAS of 0 to 3 on the word enters
                                        the slot behind the load (review 23)
``pipe_atomic_once``           Target   Word at 0. One remote integer add on it,      One response with 0, and the word ends 1
                                        alone in the target
``pipe_slot_order``            Target   Word at 0. A remote CAS of 0 to 3 on the      The load returns 3, and the store is written
                                        word and a local load of it reach their       to its bank only after the load has read
                                        heads in one cycle, the CAS wins the bank,
                                        and a local store to another row of its bank
                                        enters the slot behind the load
=============================  =======  ============================================  ============================================
