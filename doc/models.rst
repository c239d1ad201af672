Protocol models
===============

Two Murphi models check the protocol rules of the fabric at the smallest size
where requests collide. The message model (``model/imd_msg.m``) follows
requests, acknowledgments, releases, transaction barriers and block exit
across three SMs. The pipeline model (``model/imd_atomic_pipe.m``) follows the
atomic unit and the target's bank grants cycle by cycle on one 8-byte pair.
Each model compares the design against a reference it keeps beside it, and
each rule the design follows can be turned off by a constant at the top of the
model to show the failure it prevents.

Running the models
------------------

Run ``make model`` from the top of the repository. The target installs the
``rumur`` package when it is missing, generates each verifier, compiles it with
``-O2 -mcx16`` and runs it with a limit of 300 seconds. It first checks both
models with every rule in force. Such a run passes when it explores every
state with no error and reaches every cover point. It then checks each model
once more for every rule, with that rule turned off, and such a run passes
only when the model reports the failure that the rule prevents. The target
prints the states, time and result of each run, ends with a count of passed
and failed runs, and exits non-zero on any failure or on a run that did not
finish.

=====================  =======================================================
Variable               Effect
=====================  =======================================================
``MODEL_BUILD``        Build folder for the generated verifiers and their logs
                       (default ``build/model``)
``MODEL_TIME_LIMIT``   Limit per run in seconds (default 300)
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

The model holds one target with two words that form an aligned 8-byte pair in
two banks. Requests arrive at the head of a remote queue and a local queue,
and single-bit errors found by plain loads fill a scrub register. Every cycle,
the write-back stage takes its bank, and each other bank is granted to any
requester that may have it. Any legal grant is explored, so every arbitration
policy, the remote share included, is a subset of what the model checks.

=======  ===============================================================
Stage    Work
=======  ===============================================================
S1       Bank read. An operation enters only with all its words granted
         in the same cycle, and only when S2 moves on.
S2       SECDED correction and the forwarding mux. The operation holds
         here while the result it needs is an FP add not yet rounded.
S3       Execute. The FP add does its add and normalize here.
S4       ECC encode, rounding of the FP add and bank write-back, with
         priority at its bank. Barrier waits park and flips wake here.
=======  ===============================================================

For each word, the S2 mux takes the youngest older operation on that word.

=========================================  ===================================
Youngest older operation on the word       Operand taken in S2
=========================================  ===================================
Integer operation in S3                    Its result, the same cycle
Integer operation in S4                    Its result register
FP add in S3 or S4                         None, the operation holds
Written back in the previous cycle         The write-back register
None                                       The corrected read
Poisoned operation in S3 or S4             Its own operand word, with that
                                           word's poison
=========================================  ===================================

Values are two bits wide. An integer add adds one and an FP add adds two,
modulo four, and an FP add that is forwarded before rounding gives a wrong
value. A CAS swaps in 3 when the word is 0. The 64-bit add carries from the
low word into the high word. A barrier keeps pending arrivals in the low word
and the phase in the high word.

Three mixes start from reset, each with at most five operations from either
queue.

==========  ==================================================================
Mix         Operations and fault
==========  ==================================================================
Forwarding  32-bit integer add on either word, FP add on either word, CAS on
            the low word, 64-bit add, one uncorrectable error on the low word
Plain       Integer add, 32-bit load and store on the low word, 64-bit load
            and store, one single-bit error on either word
Barrier     Arrive and wait on phase 0, one uncorrectable error on either word
==========  ==================================================================

The reference serializes each operation when it enters S1 and each plain
access when it is granted. It records what every operation must return and
checks it at write-back or grant, with poison. It also checks that writes to a
word land in serial order, that a 64-bit load is never torn, that a barrier
update wakes exactly the waits that the serial order parks, and that memory
and the parked waits match the reference whenever the pipeline is idle. A
liveness property checks that the pipeline can always drain. Fifteen cover
points make sure that every forwarding source, both FP holds, poison
forwarding, the same-address hold, a pending scrub meeting a store, parking,
waking by a flip and waking by poison are reached.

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

Atomic pipeline:

#. The forwarding mux follows the table above.
#. An operation holds in S2 while the result it needs is an FP add in S3 or S4
   (at most two cycles), and S1 accepts nothing while S2 holds.
#. While an operation holds in S2, its operand register keeps loading every
   word that has a forwarding source. Otherwise it falls back to its own read
   once that source has written back, and the read is stale.
#. A poisoned operation returns poison and writes nothing. Its forwarded
   value is its own operand, word by word with that word's poison, so a
   32-bit operation on the good word of a poisoned 64-bit operation still
   succeeds.
#. A plain access to a word waits while an operation on that word is in S2 or
   S3, and write-back owns the bank in S4.
#. The two banks of an aligned 8-byte pair are granted together whenever a
   plain access uses both words.
#. A load that corrects a single-bit error requests a scrub, which is a fresh
   read-modify-write through the pipeline under the same-address hold. A
   request that finds the scrub register full is dropped, because the next
   read of the word requests it again.
#. Waits park and flips wake at write-back, in pipeline order.
#. Any barrier operation that finds its barrier poisoned wakes every wait
   parked on it with poison.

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

- One pair of words, two queue heads, at most five operations per run, and
  one fault per run.
- Minimum, maximum, logic, exchange, packed 16-bit adds and sub-word merges
  are left out. They use the same forwarding paths as the integer add or the
  FP add.
- An uncorrectable error is injected only into a word that no operation in
  the pipeline holds, because the serial order has no place for it otherwise.
- The transaction barrier is reduced to arrive and wait. Expect and byte
  updates are the same 64-bit read-modify-write.
- With the pair grant turned off, only 64-bit loads are split across cycles.

Results
-------

Measured with ``make model`` over three runs on a shared development machine
(Intel Xeon, rumur 2025.02.02, two verifier threads per model). The times
include generating and compiling the verifier, and they vary with the load on
the machine.

=============================  ===========  ==========  ===========  ==========
Run                            State size   States      Time         Result
=============================  ===========  ==========  ===========  ==========
Message model                  842 bits     569,179     45 to 65 s   No error
Pipeline model                 236 bits     1,115,287   75 to 97 s   No error
=============================  ===========  ==========  ===========  ==========

Every run with one rule turned off failed as expected, within 30 seconds each
except the run without the poison wake, which explores every state to show
the liveness failure and takes up to 110 seconds. The whole target takes four
and a half to five minutes.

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
``pipe_fp_then_int``           Atomic   FP add on a word, then an integer add on it   The integer add returns the rounded FP
                                        the next cycle                                result, and the word ends one higher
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
=============================  =======  ============================================  ============================================
