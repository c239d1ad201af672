================================
Imst-DSM interface specification
================================

Imst-DSM lets every SM of a GPU processing cluster load, store and
atomically update the shared memory of the other SMs in its thread-block
cluster. Each SM is served by one node. The node accepts the SM's warp
instructions, coalesces their lanes into 32-byte request flits, and serves
the flits that other nodes send to its own shared memory. Two single-hop
crossbars join the nodes, one for requests and one for responses. A
control unit holds the cluster map, launches clusters, keeps the error log
and is reached over APB. The block runs on one clock, ``clk``, and has one
active-low reset, ``rst_n``.

Everything in this document can be seen at the ports or in the registers
of ``imd_top``, so you can build a reference model and tests from it
without reading the RTL. Types and encodings are those of the package
``imd_pkg``.

Memory, ranks and clusters
==========================

Every SM owns ``SMEM_KIB`` KiB of shared memory, built as ``BANKS`` banks
of 32-bit words. Word *w* (byte offset 4\ *w*) sits in bank *w* mod
``BANKS`` at row *w* / ``BANKS``. Two accesses conflict on a bank when
they touch different rows of the same bank.

A cluster is a set of 1, 2, 4, 8 or 16 SMs with an 8-bit cluster id. Each
member hosts one thread block and has a rank, 0 to size-1. Clusters of
different sizes coexist in the fabric. The work distributor writes each
member's configuration over APB and then launches the cluster (see
`Launch`_). From then on the member is *live*.

DSM instructions name memory with a 22-bit cluster address.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Content
   * - 21:18
     - Rank, relative to the issuing SM's cluster
   * - 17:0
     - Byte offset in the shared memory of that rank

The issuing node translates the rank to a physical SM through the rank
map loaded at launch. A target serves a request only while it is live and
the request comes from its own cluster, so no cluster can reach another's
memory, whatever its rank map says.

The work distributor must map every rank below the cluster size to an SM
below ``CLUSTER_SMS``. The fabric does not check this.

Ports
=====

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Parameter
     - Meaning
   * - ``Cfg``
     - Build configuration of type ``cfg_t``, default ``CfgDefault`` (see
       `Build configuration`_)
   * - ``issue_beat_t``, ``wrsp_t``, ``lmem_req_t``, ``lmem_rsp_t``,
       ``req_flit_t``, ``rsp_flit_t``
     - Port and flit types, defaulting to the structs of ``imd_pkg``

``Sms`` below stands for ``Cfg.cluster_sms``. Every per-SM port is an
array indexed by physical SM.

Signals
-------

.. list-table::
   :header-rows: 1
   :widths: 25 10 20 45

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset of the whole block
   * - ``issue_valid_i``
     - in
     - [Sms]
     - Warp issue beat valid
   * - ``issue_ready_o``
     - out
     - [Sms]
     - Warp issue beat accepted
   * - ``issue_beat_i``
     - in
     - ``issue_beat_t`` [Sms]
     - Command or data beat
   * - ``wrsp_valid_o``
     - out
     - [Sms]
     - Warp response beat valid
   * - ``wrsp_ready_i``
     - in
     - [Sms]
     - Warp response beat taken
   * - ``wrsp_o``
     - out
     - ``wrsp_t`` [Sms]
     - Warp response beat
   * - ``lmem_req_valid_i``
     - in
     - [Sms]
     - Local shared-memory request valid
   * - ``lmem_req_ready_o``
     - out
     - [Sms]
     - Local request accepted
   * - ``lmem_req_i``
     - in
     - ``lmem_req_t`` [Sms]
     - One warp of local accesses
   * - ``lmem_rsp_valid_o``
     - out
     - [Sms]
     - Local response valid
   * - ``lmem_rsp_ready_i``
     - in
     - [Sms]
     - Local response taken
   * - ``lmem_rsp_o``
     - out
     - ``lmem_rsp_t`` [Sms]
     - Local response
   * - ``l1_drain_req_o``
     - out
     - [Sms]
     - L1 store-buffer drain request, four-phase
   * - ``l1_drain_ack_i``
     - in
     - [Sms]
     - L1 drain acknowledge
   * - ``l1_inv_req_o``
     - out
     - [Sms]
     - L1 invalidate request, four-phase
   * - ``l1_inv_ack_i``
     - in
     - [Sms]
     - L1 invalidate acknowledge
   * - ``exit_req_i``
     - in
     - [Sms]
     - Block exit request, four-phase
   * - ``exit_ack_o``
     - out
     - [Sms]
     - Block exit acknowledge
   * - ``exit_status_o``
     - out
     - ``status_e`` [Sms]
     - Exit result, valid while ``exit_ack_o`` is high
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB byte address
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB write data, byte strobes, protection (ignored)
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB read data, ready, error
   * - ``irq_o``
     - out
     - 1
     - Level interrupt from the error log

Handshakes
----------

The issue, warp response and local ports use valid/ready. A transfer
takes place on a rising edge of ``clk`` where valid and ready are both
high. The sender must not let valid depend on ready, must keep valid high
until the transfer, and must hold the payload stable while valid is high
and ready is low. The fabric follows the same rules on ``wrsp_valid_o``
and ``lmem_rsp_valid_o``. Ready may depend on valid.

The L1 drain, L1 invalidate and block exit ports use a four-phase
handshake. The requester raises its request and holds it until the
acknowledge rises. It then lowers the request, and the responder lowers
the acknowledge. A new request may rise only after the acknowledge has
fallen. Either side may take any number of cycles at each step.

The APB port follows APB4. ``pready_o`` is low during reset and in the
first cycle after the internal reset is released, so an access whose
access phase falls in that cycle waits one cycle. At every other time
``pready_o`` is high, and every access completes in its first access
cycle.

Warp instructions
=================

The SM issues one warp instruction at a time on its issue port. An
instruction is a command beat followed by the data beats it needs. A beat
is 1024 bits wide and carries one 32-bit register of all 32 lanes, lane
*l* in ``data[32*l +: 32]``. The SM sets ``last`` on the final beat of the
instruction, which is the command beat itself when there are no data
beats. The fabric reads ``cmd`` only on the command beat. The SM may leave
idle cycles between the beats of one instruction but must not interleave
instructions.

On the command beat of a load, store or atomic, lane *l*'s cluster
address is in ``data[32*l +: 22]``. Bits 31:22 of each lane field are
ignored.

Command fields
--------------

.. list-table::
   :header-rows: 1
   :widths: 16 8 30 46

   * - Field
     - Bits
     - Used by
     - Meaning
   * - ``op``
     - 4
     - every instruction
     - Instruction, ``op_e``
   * - ``amo``
     - 4
     - ``OpAtomic``
     - Atomic function, ``amo_e``
   * - ``size``
     - 3
     - ``OpLoad``, ``OpStore``, ``OpAtomic``
     - log2 of the bytes per lane, 0 to 4
   * - ``warp``
     - 6
     - every instruction
     - Warp, echoed in the response
   * - ``active``
     - 32
     - ``OpLoad``, ``OpStore``, ``OpAtomic``
     - Lanes taking part
   * - ``scope``
     - 2
     - ``OpFenceRel``, ``OpFenceAcq``
     - ``ScopeBlock``, ``ScopeCluster`` or ``ScopeDevice``
   * - ``phase``
     - 1
     - ``OpTxbarWait``, ``OpCbarWait``
     - Parity of the phase waited for
   * - ``txbar_en``
     - 1
     - ``OpStore``, ``OpBulk``
     - The data is counted into a transaction barrier
   * - ``txbar``
     - 18
     - ``OpStore``, ``OpBulk``
     - Byte offset of that barrier in each destination's memory,
       8-byte aligned
   * - ``addr``
     - 22
     - ``OpTxbarExpect``, ``OpTxbarArrive``, ``OpTxbarWait``, ``OpBulk``
     - Barrier cluster address, or for ``OpTxbarWait`` and ``OpBulk`` a
       byte offset in bits 17:0 (rank bits ignored)
   * - ``rank_mask``
     - 16
     - ``OpBulk``
     - Destination ranks, bit *r* for rank *r*
   * - ``source_offset``
     - 18
     - ``OpBulk``
     - Source byte offset in the SM's own memory
   * - ``bytes``
     - 32
     - ``OpTxbarExpect``, ``OpBulk``
     - Expected byte count, or copy size

Fields an instruction does not use are ignored.

Instruction summary
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 6 22 14 18 22

   * - Instruction
     - ``op``
     - Data beats after the command beat
     - Response beats
     - Completion
     - In this release
   * - ``dsm.ld``
     - 0x0
     - none
     - 1, 2 or 4
     - data in lane order
     - built
   * - ``dsm.st``
     - 0x1
     - 1 for sizes 0 to 2, 2 for 8 bytes, 4 for 16 bytes
     - none
     - posted
     - built
   * - ``dsm.atom``
     - 0x2
     - 1, 2 or 4 (see `Atomics`_)
     - 1 or 2
     - old values
     - built
   * - ``txbar.expect``
     - 0x3
     - none
     - none
     - posted
     - built
   * - ``txbar.arrive``
     - 0x4
     - none
     - none
     - posted
     - built
   * - ``txbar.wait``
     - 0x5
     - none
     - 1
     - wake, with warp mask
     - built
   * - ``dsm.bulk``
     - 0x6
     - none
     - 1
     - every destination acknowledged
     - built
   * - ``fence.rel``
     - 0x7
     - none
     - 1
     - release done
     - built
   * - ``fence.acq``
     - 0x8
     - none
     - 1
     - acquire done
     - built
   * - ``cbar.arrive.release``
     - 0x9
     - none
     - 1
     - release done and arrival counted
     - built in the node (see `Cluster barrier`_)
   * - ``cbar.wait.acquire``
     - 0xA
     - none
     - 1
     - barrier released, with warp mask
     - built in the node (see `Cluster barrier`_)

Opcodes 0xB to 0xF, sizes 5 to 7, atomic sizes other than 2 and 3 and
atomic function 0xF are reserved. The SM must not issue them.

The SM must hold a warp after a load, an atomic, a fence, a barrier wait
or a cluster-barrier arrive until its response beat has arrived. Stores,
``txbar.expect`` and ``txbar.arrive`` are posted and return nothing. A
bulk copy returns a completion beat, but the warp need not wait for it.

Loads and stores
----------------

Each active lane moves 1, 2, 4, 8 or 16 bytes (``size`` 0 to 4). Its
offset must be a multiple of that size. Store data and load results use the same beat
layout. Beat *b* holds bytes 4\ *b* to 4\ *b*\ +3 of each lane's value,
so the first beat holds the least significant four bytes. A store of 1 or
2 bytes takes the low byte or bytes of the lane's 32-bit field and
ignores the rest. A load of 1 or 2 bytes returns the value zero-extended
to 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - ``size``
     - Bytes per lane
     - Store data beats
     - Load response beats
   * - 0, 1, 2
     - 1, 2, 4
     - 1
     - 1
   * - 3
     - 8
     - 2
     - 2
   * - 4
     - 16
     - 4
     - 4

Lanes of one instruction may point anywhere, at any rank. Lanes that fall
in one rank and one 32-byte sector travel together in one flit. Where two
lanes of one store write the same byte, the higher lane's byte is
written. Lanes of one load that read the same word all receive the same
value.

A store with ``txbar_en`` also counts its bytes into the transaction
barrier at offset ``txbar`` in each destination's memory (see
`Transaction barriers`_).

Atomics
-------

An atomic lane reads a 32-bit (``size`` 2) or 64-bit (``size`` 3) word,
naturally aligned, combines it with its operand, writes the result and
returns the old value. 64-bit operations exist for the integer functions
only.

.. list-table::
   :header-rows: 1
   :widths: 12 8 10 70

   * - Function
     - ``amo``
     - Sizes
     - Result written
   * - ``AmoAdd``
     - 0x0
     - 32, 64
     - old + operand, wrapping
   * - ``AmoMinS``
     - 0x1
     - 32, 64
     - signed minimum
   * - ``AmoMaxS``
     - 0x2
     - 32, 64
     - signed maximum
   * - ``AmoMinU``
     - 0x3
     - 32, 64
     - unsigned minimum
   * - ``AmoMaxU``
     - 0x4
     - 32, 64
     - unsigned maximum
   * - ``AmoAnd``
     - 0x5
     - 32, 64
     - old AND operand
   * - ``AmoOr``
     - 0x6
     - 32, 64
     - old OR operand
   * - ``AmoXor``
     - 0x7
     - 32, 64
     - old XOR operand
   * - ``AmoExch``
     - 0x8
     - 32, 64
     - operand
   * - ``AmoCas``
     - 0x9
     - 32, 64
     - swap if old equals compare, otherwise nothing is written
   * - ``AmoFAdd``
     - 0xA
     - 32
     - binary32 sum
   * - ``AmoFMin``
     - 0xB
     - 32
     - binary32 minimumNumber
   * - ``AmoFMax``
     - 0xC
     - 32
     - binary32 maximumNumber
   * - ``AmoHAdd2``
     - 0xD
     - 32
     - two binary16 sums, on bits 15:0 and 31:16
   * - ``AmoBAdd2``
     - 0xE
     - 32
     - two bfloat16 sums, on bits 15:0 and 31:16

The operand beats follow the command beat.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Data beats
   * - 32-bit, not CAS
     - operand
   * - 64-bit, not CAS
     - operand low, operand high
   * - 32-bit CAS
     - compare, swap
   * - 64-bit CAS
     - compare low, compare high, swap low, swap high

The response returns the old value in one beat (32-bit) or two beats
(64-bit, low half first). A CAS whose compare fails still returns the old
value with status ``StOk``, so you tell success by comparing it with the
compare value.

Lanes of one atomic that address the same word are performed one after
another in lane order, and each lane returns the value it found. For
example, 32 lanes of ``AmoAdd`` 1 on one word that holds 0 return 0 to 31
and leave 32.

The floating-point functions follow IEEE 754 with these rules.

* ``AmoFAdd`` rounds to nearest even. Subnormal inputs and results are
  kept, never flushed. Overflow gives an infinity of the right sign. A
  NaN input, or the sum of opposite infinities, gives the canonical NaN
  0x7FC00000. An exact zero sum is +0, except that (-0) + (-0) is -0.
* ``AmoFMin`` and ``AmoFMax`` are minimumNumber and maximumNumber. If one
  input is a NaN the other is returned, if both are NaN the result is
  0x7FC00000, and -0 is less than +0.
* ``AmoHAdd2`` adds two pairs of binary16 values and ``AmoBAdd2`` two
  pairs of bfloat16 values, each half on its own, with the same rules as
  ``AmoFAdd``. Their canonical NaNs are 0x7E00 and 0x7FC0.

No exception flags are reported. A floating-point function with ``size``
3, or in a build without ``FPAMO``, fails every active lane with
``StUnsupported``.

A target performs one 32-bit or 64-bit atomic lane per cycle, and an
integer atomic right behind another on the same word does not wait. An
atomic that needs the result of a floating-point atomic ahead of it on
the same word waits at the head of its queue until that atomic reaches
write-back, at most two cycles. A load or store of a word waits in the
same way for any atomic ahead of it on that word. Requests on other
words keep entering meanwhile.

Lane statuses
-------------

Every lane of a load or atomic response carries a status. Posted
instructions report their failures through the error log and the next
release completion.

.. list-table::
   :header-rows: 1
   :widths: 18 6 76

   * - Status
     - Value
     - Returned when
   * - ``StOk``
     - 0
     - The lane succeeded, or it is inactive
   * - ``StRank``
     - 1
     - The lane's rank is at or past the cluster size
   * - ``StRange``
     - 2
     - A byte of the access lies past ``SMEM_KIB`` KiB
   * - ``StAlign``
     - 3
     - The offset is not a multiple of the access size
   * - ``StExited``
     - 4
     - The destination SM is not live, or is live for another cluster
   * - ``StPoison``
     - 5
     - A word the lane read had an uncorrectable ECC error
   * - ``StUnsupported``
     - 6
     - The operation is left out of the build or not built in this
       release
   * - ``StBulkArgs``
     - 7
     - A bulk copy's arguments are malformed

The issuing node checks each active lane in this order, and the first
failing check decides the status.

#. The instruction itself: a floating-point function with ``size`` 3,
   or in a build without ``FPAMO``, gives ``StUnsupported`` on every
   active lane.
#. Rank: ``StRank``.
#. Range: ``StRange``. For a store with ``txbar_en``, an 8-byte barrier
   at ``txbar`` that does not fit also gives ``StRange``.
#. Alignment: ``StAlign``. For a store with ``txbar_en``, a ``txbar``
   that is not a multiple of 8 also gives ``StAlign``.

A lane that fails these checks sends nothing and writes nothing. The
lanes that pass are sent to their targets. A target answers with
``StExited`` when it is not live or the request comes from another
cluster, and with ``StRange`` when the sector lies past its memory. It
then writes nothing for the whole flit. Otherwise a lane any of whose
words was read with an uncorrectable error gets ``StPoison``. An issue
check outranks a target status, and a target status outranks poison.

A lane whose status is not ``StOk`` returns zero in every beat. An
inactive lane returns ``StOk`` and zero. If no lane sends a flit, a load
or atomic still completes with its full set of beats.

Warp response port
------------------

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 4
     - Opcode of the instruction
   * - ``warp``
     - 6
     - Warp of the instruction, or the lowest warp in ``warp_mask``
   * - ``warp_mask``
     - 64
     - For ``txbar.wait`` and ``cbar.wait.acquire`` completions, one bit
       per warp completed by this beat. Zero for every other beat
   * - ``status``
     - 3
     - Status of the lowest-numbered lane that is not ``StOk``, or
       ``StOk``. For a one-beat completion, the result of the
       instruction
   * - ``lane_status``
     - 32 x 3
     - Status of each lane. A one-beat completion repeats ``status`` in
       every lane
   * - ``beat``
     - 2
     - Register index of this beat, 0 to 3
   * - ``last``
     - 1
     - Final beat of the response
   * - ``data``
     - 1024
     - Lane *l* in ``data[32*l +: 32]``. Zero for one-beat completions

Every beat of a multi-beat response carries the same ``status`` and
``lane_status``. The beats of one response leave back to back in
``beat`` order and are never interleaved with another response.
Responses of different instructions may leave in any order, because each
names its warp.

Local shared-memory port
========================

The local port carries the SM's own shared-memory traffic, one warp per
request. It carries no atomics. Atomics and barrier operations on the
SM's own memory go through the issue port with the SM's own rank.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Field
     - Bits
     - Meaning
   * - ``write``
     - 1
     - Write request
   * - ``active``
     - 32
     - Lanes taking part
   * - ``word``
     - 32 x 16
     - Word offset of each lane (byte offset / 4)
   * - ``byte_en``
     - 32 x 4
     - Bytes each lane writes, ignored on reads
   * - ``data``
     - 32 x 32
     - Write data of each lane

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Response field
     - Bits
     - Meaning
   * - ``range_err``
     - 32
     - The lane's word lies past ``SMEM_KIB`` KiB and was not accessed
   * - ``poison``
     - 32
     - The lane read or merged into a word with an uncorrectable error
   * - ``data``
     - 32 x 32
     - Read data of each lane, the whole word

Every request gets exactly one response, in request order, writes
included. A write response carries zero data. A lane that is inactive,
out of range or poisoned returns zero data. The local port does not
check the live state, because the memory is the SM's own.

The node keeps up to nine local requests and packet reads of its bulk
engine outstanding, which covers the local round trip of a stream of one
request per cycle. That count therefore never closes the local port
while the SM takes every response in the cycle it is valid, although the
port can still wait on the banks, for example behind a warp whose lanes
need more than one wave. The port accepts up to eleven requests whose
responses have not been taken: nine toward the target and two waiting
for ``lmem_rsp_ready_i``. An SM that holds ``lmem_rsp_ready_i`` low may
also hold up its own DSM instructions behind an own-rank access, but not
the traffic of other SMs. While a bulk copy reads, the local port and
the copy's packet reads take turns.

Lanes of one write that meet on one word are merged byte by byte, the
higher lane winning where both enable a byte, and the merged bytes are
written in one bank cycle. No access ever sees the bytes of one such
lane without those of the other. Each lane is a 32-bit access, so lanes
on the two words of an 8-byte pair may be performed in different cycles.

A write that enables only part of a word with an uncorrectable error
writes nothing, and every lane that writes the word sets its ``poison``
bit, so the word stays uncorrectable. A write that enables all four bytes
of such a word replaces it with good ECC.

Ordering between the local port and the issue port is given under
`Ordering`_.

Registers
=========

The control unit is an APB4 slave with 32-bit data and a 12-bit byte
address. An address whose bits 1:0 are not zero is unmapped. Apart from
the first cycle after reset (see `Handshakes`_), there are no wait
states.

Every access is sampled in its setup phase. The read data, ``pslverr_o``
and the decision whether a launch is refused reflect the state in that
cycle, and a write takes effect at the end of its access phase. You must
hold the address, write data and strobes stable through the access
phase, as APB requires.

``pslverr_o`` is asserted in the access phase of an access to an
unmapped address, a write to a read-only register, or a read of a
write-only register. Such a write has no effect and such a read returns
zero. ``pstrb_i`` selects the bytes written on read-write registers only.
A write to ``LAUNCH`` or ``ERR_STATUS`` acts whatever the strobes.
``pprot_i`` is ignored. Reserved bits read as zero.

.. list-table::
   :header-rows: 1
   :widths: 14 18 10 18 40

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x494D4453
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Block version
   * - 0x008
     - ``FEATURES``
     - RO
     - build
     - Feature bits of the build
   * - 0x00C
     - ``PARAMS``
     - RO
     - build
     - Size parameters of the build
   * - 0x010
     - ``SMEM``
     - RO
     - build
     - Shared memory per SM
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - Initialization sweep state
   * - 0x018
     - ``REMOTE_SHARE``
     - RW
     - 4
     - Remote share of bank cycles
   * - 0x01C
     - ``ECC_INJECT``
     - RW
     - 0
     - ECC fault injection
   * - 0x020
     - ``LAUNCH``
     - WO
     - none
     - Launches a cluster
   * - 0x024
     - ``LAUNCH_STATUS``
     - RO
     - 0
     - Result of the last launch
   * - 0x030
     - ``ERR_STATUS``
     - RW1C
     - 0
     - Error log state
   * - 0x034
     - ``ERR_INFO``
     - RO
     - 0
     - Held error record
   * - 0x038
     - ``ERR_OFFSET``
     - RO
     - 0
     - Offset of the held error
   * - 0x03C
     - ``ERR_COUNT``
     - RO
     - 0
     - Errors after the first
   * - 0x040
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enable
   * - 0x044
     - ``CE_COUNT``
     - RO
     - 0
     - Corrected ECC errors
   * - 0x050
     - ``WDOG_LIMIT``
     - RW
     - 64
     - Watchdog limit for trackers, copies, fences and exits
   * - 0x054
     - ``WDOG_WAIT_LIMIT``
     - RW
     - 0
     - Watchdog limit for parked barrier waits
   * - 0x058
     - ``WDOG_EXPIRED``
     - RO
     - 0
     - SMs with a tracker, copy, fence or exit past its limit
   * - 0x05C
     - ``WDOG_WAIT_EXPIRED``
     - RO
     - 0
     - SMs with a parked wait past its limit
   * - 0x100 + 16\ *s*
     - ``BLOCK_CFG(s)``
     - RW
     - 0
     - Next launch configuration of SM *s*
   * - 0x104 + 16\ *s*
     - ``RANK_MAP0(s)``
     - RW
     - 0
     - Rank map, ranks 0 to 7
   * - 0x108 + 16\ *s*
     - ``RANK_MAP1(s)``
     - RW
     - 0
     - Rank map, ranks 8 to 15
   * - 0x10C + 16\ *s*
     - ``BLOCK_STATE(s)``
     - RO
     - 0
     - Live state of SM *s*

The per-SM registers exist for *s* below ``CLUSTER_SMS``. Every other
address is unmapped.

Register fields
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Register
     - Bits
     - Field
   * - ``FEATURES``
     - 0
     - ``MCAST``, multicast bulk copies built
   * -
     - 1
     - ``FPAMO``, floating-point atomics built
   * -
     - 2
     - ``ECC``, SECDED built
   * - ``PARAMS``
     - 7:0
     - ``CLUSTER_SMS``
   * -
     - 15:8
     - ``BANKS``
   * -
     - 23:16
     - ``TRACKERS``
   * - ``SMEM``
     - 8:0
     - ``SMEM_KIB``
   * - ``STATUS``
     - 0
     - Every node has finished its initialization sweep
   * -
     - 31:16
     - Bit 16+\ *s* is set once SM *s* has finished its sweep
   * - ``REMOTE_SHARE``
     - 4:0
     - Remote share in sixteenths, 0 to 16. The field reads back as
       written, and the targets use values above 16 as 16
   * - ``ECC_INJECT``
     - 3:0
     - Target SM
   * -
     - 8
     - 1 flips two bits, 0 flips one
   * -
     - 31
     - Armed. Write 1 to arm and 0 to disarm. The bit reads 1 until the
       next bank write of the target SM has taken the fault, then 0 (see
       `ECC and fault injection`_)
   * - ``LAUNCH``
     - 7:0
     - Cluster id to launch
   * - ``LAUNCH_STATUS``
     - 1:0
     - Result of the last launch: 0 none, 1 launched, 2 refused
   * -
     - 15:8
     - Cluster id of the last launch
   * - ``ERR_STATUS``
     - 0
     - A record is held. Writing 1 clears the whole log (record, count,
       overflow and ``CE_COUNT``)
   * -
     - 1
     - Overflow, set while ``ERR_COUNT`` is not zero. Writing it does
       nothing
   * -
     - 2
     - The held record is an uncorrectable ECC error. Writing it does
       nothing
   * - ``ERR_INFO``
     - 2:0
     - Kind, see `Error log`_
   * -
     - 11:8
     - Reporting SM
   * -
     - 15:12
     - Source SM
   * - ``ERR_OFFSET``
     - 17:0
     - Byte offset, see `Error log`_
   * - ``ERR_COUNT``
     - 15:0
     - Errors after the first, saturating at 0xFFFF
   * - ``IRQ_ENABLE``
     - 0
     - Raise ``irq_o`` while ``ERR_STATUS`` bit 0 is set
   * - ``CE_COUNT``
     - 15:0
     - Corrected ECC errors since the log was last cleared, saturating
   * - ``WDOG_LIMIT``
     - 15:0
     - Limit *L* in units of 1024 cycles. 0 stops the watch
   * - ``WDOG_WAIT_LIMIT``
     - 15:0
     - Limit for parked waits in units of 1024 cycles. 0 stops the watch
   * - ``WDOG_EXPIRED``
     - 15:0
     - Bit *s* is set while SM *s* has a logged tracker, copy, fence or
       exit still outstanding
   * - ``WDOG_WAIT_EXPIRED``
     - 15:0
     - Bit *s* is set while SM *s* has a logged parked wait still
       outstanding
   * - ``BLOCK_CFG(s)``
     - 7:0
     - Cluster id
   * -
     - 11:8
     - Rank
   * -
     - 16:12
     - Cluster size, 1, 2, 4, 8 or 16
   * -
     - 23:17
     - Warp count, 1 to 64
   * -
     - 31
     - Member of the next launch of this cluster id. Cleared by a
       successful launch
   * - ``RANK_MAP0(s)``
     - 4\ *r*\ +3:4\ *r*
     - Physical SM of rank *r*, for *r* = 0 to 7
   * - ``RANK_MAP1(s)``
     - 4\ *k*\ +3:4\ *k*
     - Physical SM of rank 8+\ *k*, for *k* = 0 to 7
   * - ``BLOCK_STATE(s)``
     - 0
     - Live
   * -
     - 1
     - Sweep done
   * -
     - 2
     - Cluster-barrier phase of the block, 0 after launch
   * -
     - 3
     - The block has arrived at the cluster barrier and waits for the
       other members
   * -
     - 4
     - An exit is in progress (requested and not yet acknowledged)
   * -
     - 15:8
     - Cluster id loaded by the last launch
   * -
     - 19:16
     - Rank loaded by the last launch

``irq_o`` is ``IRQ_ENABLE`` bit 0 AND ``ERR_STATUS`` bit 0.

``BLOCK_CFG`` and the rank maps hold the configuration of the next
launch. Writing them never changes a live block, whose state you read in
``BLOCK_STATE``.

Launch
------

Writing cluster id *X* to ``LAUNCH`` launches every SM whose
``BLOCK_CFG`` has bit 31 set and cluster id *X*. The launch is refused
when any of these holds:

* no SM is marked for *X*,
* a live SM already has cluster id *X*,
* a marked SM is live.

A refused launch changes nothing except ``LAUNCH_STATUS`` and the error
log, where it is logged with kind 5, the cluster id in ``ERR_OFFSET`` and
source SM 0. Its reporting SM is the lowest-numbered live SM that is
marked for *X* or already has cluster id *X*, or SM 0 when there is none,
which happens only when no SM is marked. A successful launch loads each
member's cluster id, rank, size, warp count and rank map into its node,
makes it live and clears its bit 31. The launch or refusal takes effect
when the write to ``LAUNCH`` completes, so once a read of
``LAUNCH_STATUS`` shows the launch, every member serves requests.

The members of one launch must agree on the size and the rank map, their
ranks must differ and be below the size, and the size must equal the
number of members. The fabric does not check this.

A block leaves the live state only by reset or through the block-exit
port (see `Block exit`_). An exit clears the live bit, the barrier phase
and the barrier arrival, and ``BLOCK_STATE`` keeps showing the cluster id
and rank of the block that exited. Only a live SM counts for the refusal
rules above, so a new cluster can be launched onto an SM as soon as its
exit is acknowledged.

Error log
---------

The first error is held in full in ``ERR_INFO`` and ``ERR_OFFSET``, and
``ERR_STATUS`` bit 0 is set. Each later error increments ``ERR_COUNT``,
which sets the overflow bit. An uncorrectable ECC error replaces a held
corrected-error record, and the replaced record is counted. A held
record of any other kind stays until the log is cleared. Every corrected
error increments ``CE_COUNT``, whether it is held or counted.

.. list-table::
   :header-rows: 1
   :widths: 6 22 20 20 32

   * - Kind
     - Event
     - Reporting SM
     - Source SM
     - ``ERR_OFFSET``
   * - 1
     - Corrected ECC error
     - SM whose memory holds the word
     - SM whose access found it
     - Byte offset of the word
   * - 2
     - Uncorrectable ECC error
     - SM whose memory holds the word
     - SM whose access found it
     - Byte offset of the word
   * - 3
     - Access to an exited rank
     - Target SM
     - Requesting SM
     - Byte offset of the flit's sector
   * - 4
     - Out of range at the target or on the local port
     - Target SM
     - Requesting SM
     - Byte offset of the flit's sector, or of the lowest failing local
       lane
   * - 5
     - Launch refused
     - See `Launch`_
     - 0
     - Cluster id
   * - 6
     - Watchdog
     - SM that owns the item
     - SM that owns the item
     - Item class in bits 10:8 (0 tracker, 1 copy, 2 fence, 3 exit,
       4 parked wait) and its index in bits 6:0 (tracker, copy or warp,
       and 0 for a fence or an exit, of which each SM has one)
   * - 7
     - Posted-write error
     - Issuing SM
     - Responding SM, or the issuing SM for an issue check
     - Byte offset of the flit's sector in the responding SM's memory, or
       of the lowest failing lane

An error is reported once per failing flit, once per faulty word that a
read finds, and once per local request with range errors. A posted store
or barrier update that fails at its target with ``StExited`` or
``StRange`` is therefore reported twice, with kind 3 or 4 by the target
and kind 7 by the issuer. One that the target answers with
``StUnsupported`` is reported once, with kind 7. A posted instruction
with lanes that fail the issue checks is reported once with kind 7, for
its lowest failing lane, however many flits it would have sent. The read
inside a scrub reports nothing.

Each target raises at most one report per cycle. When several errors
occur at one target in the same cycle, it reports the first in this
order and counts the others in that report:

#. an uncorrectable error found by a load or a local read,
#. an error found by an atomic or a sub-word merge,
#. a corrected error found by a load or a local read,
#. a refused flit from the ordered queue, then the bulk queue, then the
   SM's own rank,
#. a local request with range errors.

Among the words of one read, the lowest-numbered bank comes first. Each
faulty word counts as one error, and so does each refused flit or local
request. A report names how many errors it counts besides its own and how
many of those are corrected ECC errors. ``ERR_COUNT`` counts the
unreported errors like any error after the first, and ``CE_COUNT`` counts
every corrected one among them, so both counts are exact when several
errors of one node meet in one cycle.

The log takes the reports of one cycle one at a time in this order: by
SM, lowest first, within one SM the target before the request agent,
then the watchdog, and a launch refusal last. Each report is held or counted by the rules
above, so an uncorrectable error also beats a corrected one of the same
cycle. A node report appears in the registers 3 cycles after the node
raises it, which means that an access whose setup phase comes 3 or more
cycles later reads it. A clear of the log and a launch refusal take
effect when their write completes. A report raised in the cycle before
the setup phase of the clearing write, or later, survives the clear and
may become the first record of the new log.

Reset and initialization
========================

The block has one clock domain and one reset, so a reset always resets
the whole block. ``rst_n`` takes effect at once when it falls. When it
rises, the internal reset is released on the second rising edge of
``clk`` that follows.

Reset clears all control state, sets every register to its reset value,
leaves no cluster live, and leaves the contents of the shared memory
undefined. Every node's cluster size is then zero, so an SM that
issues a DSM load or atomic before its block is launched gets ``StRank``
on every active lane.

After reset each node sweeps its memory. It writes zero with good ECC to
one row of every bank per cycle, all banks at once, so the sweep lasts
``bank_rows`` = ``SMEM_KIB`` x 256 / ``BANKS`` cycles plus a few cycles
of latency. At its end the node sets its bit in ``STATUS`` and
``BLOCK_STATE``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - ``SMEM_KIB``
     - ``BANKS``
     - Sweep cycles (``bank_rows``)
   * - 256
     - 32
     - 2048
   * - 256
     - 16
     - 4096
   * - 128
     - 32
     - 1024
   * - 96
     - 16
     - 1536
   * - 64
     - 32
     - 512

No port accepts a transfer while the logic behind it is in reset. Until a
node's sweep has ended, its ``issue_ready_o`` and ``lmem_req_ready_o``
stay low and it takes no request from other nodes. Requests aimed at a
sweeping node wait in the network until the sweep has ended.
``wrsp_valid_o`` and ``lmem_rsp_valid_o`` are low during reset. The APB
port serves accesses from the first cycle after the internal reset is
released, with one wait cycle in that cycle (see `Handshakes`_), so you
can poll ``STATUS`` during the sweep. Take the first cycle in which a
ready is high as the end of reset on that port, rather than counting
cycles.

ECC and fault injection
=======================

With ``ECC`` built, every 32-bit word is stored with a 7-bit SECDED code.
A single-bit error is corrected on every read, logged with kind 1 and
counted in ``CE_COUNT``. An atomic or sub-word merge that corrects a word
writes the corrected word back with its own write. This includes a
compare-and-swap whose compare fails, which writes the corrected old
value back.

A load or local read that corrects a word queues a scrub. The scrub is a
fresh read-modify-write of the word, under the same rules as an atomic,
that reads the word again and writes it only if its own read needed
correction. It therefore never overwrites a value written after the
correcting read, and its read reports nothing. Each target queues at
most one scrub per cycle, for the lowest-numbered bank corrected in that
cycle, and holds two. A scrub that finds the queue full is dropped, and
the word stays correctable in memory until a later read corrects it and
reports it again. A correctable error can therefore be reported more
than once, and so can one that is read again before its scrub has run.

An uncorrectable error poisons what read the word and is logged with kind
2. A load lane or local read lane gets ``StPoison`` or its ``poison`` bit
and zero data. An atomic lane that reads a poisoned word returns
``StPoison`` and writes neither of its words, so the word stays
uncorrectable in memory and every later atomic on it returns
``StPoison`` as well. A 64-bit atomic with one poisoned word leaves the
other word as it was, so a 32-bit atomic on that good word, even right
behind it, finds the previous value and completes normally. A full-word
write replaces the word with good ECC. A posted store or barrier update
that finds its word uncorrectable writes nothing to it and is reported
only by the target's kind-2 record, so the next release reports
``StOk`` for it.

``ECC_INJECT`` places one fault. While armed, the next bank write cycle
of the target SM after its sweep stores the word of the lowest-numbered
bank written in that cycle with data bit 0 inverted, and also bit 1 when
bit 8 is set. Bank writes include full-word stores, sub-word merges,
local writes, atomic write-backs and scrubs. Then the arm bit clears. To
know which word takes the fault, arm the register and then write exactly
one word of that SM.

A write to ``ECC_INJECT`` changes only the bytes its strobes select. A
write whose byte 3 is enabled sets or clears the arm from bit 31, and
re-arms with the new fields even while armed or while a fault is being
taken. A write without byte 3 keeps the arm, and a fault taken in the
cycle such a write completes still clears it. An SM number at or past
``CLUSTER_SMS`` can be armed and then reads back with bit 31 set, but
it injects nothing, and the arm stays until you clear it.

Without ``ECC`` the banks store 32 bits, nothing is poisoned or
corrected, and kinds 1 and 2 never occur. ``ECC_INJECT`` then reads zero
and ignores writes, without ``pslverr_o``.

Ordering
========

A write (store, atomic, barrier update or bulk-copy data) is *performed*
when its target has written it into the banks. Every word has one home
and no copy elsewhere in the fabric, so once a write is performed every
later access to that word, from any SM, sees it or a newer value. Stores
are multi-copy atomic for this reason.

Accesses to different addresses are relaxed. The fabric may perform them
in any order, even when they come from one warp, unless a fence or a
barrier orders them.

Accesses from one SM that touch a common byte are performed in the
order the SM's ports accepted them. An instruction counts as accepted in
the cycle its command beat is accepted. This covers the issue port and the
local port together, because the SM presents each warp's requests across both ports
in program order. When both ports accept in the same cycle, the local
request comes first. The rule includes one thread's program order and
extends it to every warp of the SM. Bulk copies are outside it, and are
ordered only through their completion and their barrier.

A release of scope *S* completes only after every write, atomic and
barrier update that the SM accepted before the release, to a rank in
*S*, has been performed and acknowledged. Bulk copies to a destination
in *S* count until that destination has acknowledged them. Block scope covers the SM's own rank,
including local-port writes. Cluster scope covers every rank. Device
scope also drains the L1 store buffer through the drain handshake.
Releases that form one batch complete together (see `Fences`_).

An acquire completes only after every load and atomic that the SM
accepted before it has returned its data. Device scope also invalidates
the L1 through the invalidate handshake. Cluster and block scope touch no
L1 handshake. Because the SM holds the warp until the fence completes,
the warp's later accesses are accepted after it.

The ordering checker must accept every outcome these rules allow. In
the litmus shapes below, *x* and *y* are words in any ranks of one
cluster that start at 0, and the fences have cluster scope.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Shape
     - Program
     - Forbidden outcome
   * - Message passing
     - SM A: st *x* = 1, fence.rel, st *y* = 1.
       SM B: ld *y*, fence.acq, ld *x*
     - B reads *y* = 1 and *x* = 0
   * - Store buffering
     - SM A: st *x* = 1, fence.rel, ld *y*.
       SM B: st *y* = 1, fence.rel, ld *x*
     - Both loads read 0
   * - IRIW
     - SM A: st *x* = 1. SM B: st *y* = 1.
       SM C: ld *x*, fence.acq, ld *y*.
       SM D: ld *y*, fence.acq, ld *x*
     - C reads *x* = 1, *y* = 0 and D reads *y* = 1, *x* = 0
   * - Data through a barrier
     - SM C's barrier starts with arrival count 1. SM A: st *x* = 1
       into SM C's memory, with ``txbar`` at that barrier. SM C:
       ``txbar.expect`` 4 bytes, ``txbar.wait`` phase 0, ld *x*
     - C reads *x* = 0

Without the fences every outcome of the first three shapes is allowed.

Where requests meet
===================

This table gives the outcome wherever requests meet on one word or
resource, or states that their order is free. Where the order is free,
every word ends with, and every access returns, what one serial order of
the accesses would give, with each access indivisible on each word and on
each aligned 8-byte pair it covers.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Two lanes of one store write one byte
     - The higher lane's byte is written
   * - Two lanes of one local write meet on one word
     - Merged byte by byte, the higher lane winning, and written in one
       bank cycle
   * - Two lanes of one load read one word
     - Both get the same value from one read
   * - Two lanes of one atomic on one word
     - Performed in lane order, each returns its own old value
   * - Two SMs access one word, no fence or barrier between them
     - Order free. Each access is indivisible per word
   * - 8-byte or larger accesses from different SMs overlap
     - Order free per aligned 8-byte pair. Both words of a pair that one
       flit (remote or own-rank) or one atomic covers are read or written
       in the same cycle, so a 64-bit value is never torn. A 16-byte or
       wider access may interleave with another at the pair boundary.
       Local-port lanes are 32-bit accesses, performed word by word
   * - Sub-word stores from different sources to different bytes of one
       word
     - Both sets of bytes are written
   * - An atomic and a store from different sources on one word
     - Order free. The atomic's read and write are indivisible, so the
       store lands either before the read or after the write
   * - A remote access and a local-port access to one word in the same
       cycle
     - Order free between different SMs. For a remote CAS and a local
       store, either the store lands first and the CAS compares against
       it, or the CAS completes first and the store overwrites its result
   * - The SM's local port and its own DSM access to its own memory
     - Acceptance order is program order. In the same cycle the local
       request comes first
   * - Two DSM accesses from one SM to one address
     - Performed in acceptance order, so a load after a store returns the
       stored value
   * - A correcting read and a newer write to the same word
     - The newer write survives. The scrub reads the word again and never
       writes back a stale value
   * - Barrier updates from several sources on one barrier
     - Each is an indivisible 64-bit update in free order. A store's or
       bulk flit's data is performed before its byte count is taken off
   * - Two multicast copies with overlapping masks from different
       sources
     - Both complete. At each destination the order per word is free,
       and two destinations may end with different winners
   * - Writes to a bulk copy's source range after the copy was accepted
     - Each destination word receives the value its source word held at
       some time between acceptance and completion of the copy
   * - A block exits while a peer's access (a CAS, for example) is in
       flight to it
     - The access either completes before the exit, with its result and
       acknowledgment, or fails after it with ``StExited`` and writes
       nothing
   * - Accesses that reach a target before its launch or after its exit
     - ``StExited``, nothing written

Performance targets
===================

These are the targets the testbench measures. Each figure is a
requirement, never adjusted to a result.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Target
   * - Uncontended ``dsm.ld`` of 128 B (32 lanes of 4 contiguous bytes)
       to another SM, from the cycle its command beat is accepted to the
       cycle its last response beat is valid, with ``wrsp_ready_i`` held
       high, at 2, 8 and 16 SMs
     - at most 30 cycles
   * - All-to-all random 128 B stores at bank-conflict-free offsets, 16
       SMs, local traffic taking half the bank cycles
     - each SM delivers at least 75% of 32 B per cycle
   * - Permutation traffic, 128 B stores, 16 SMs
     - each SM delivers at least 90% of 32 B per cycle
   * - ``cbar``, all 16 SMs arriving in the same cycle with no writes
       pending, from arrive accepted to release beat valid
     - at most 20 cycles
   * - Remote share under saturating local traffic, 1,000-cycle windows
     - at least the configured share of bank cycles

The remote share is a share of all bank cycles. In every cycle in which
remote requests wait at a target, all ``BANKS`` bank cycles of that cycle
count toward the total, and remote wins contended banks while its granted
bank cycles are below ``REMOTE_SHARE``/16 of that total. A bank that only
one side wants goes to that side, so no cycle is wasted. Over a
1,000-cycle window in which remote requests wait throughout, remote
therefore receives at least the share of the window's bank cycles, or
every bank cycle it asks for if that is fewer. At the ports you observe
this as delivered remote words per window, compared with ``BANKS`` x
1,000 x share / 16.

A share of 0 holds remote traffic to the banks that local traffic leaves
free from the cycle in which it reaches the target, whatever share was set
before. A share lowered to another value keeps the credit that remote
traffic earned at the old one, at most 4 x ``BANKS`` bank cycles, which
can only give remote traffic more than the new share.

Each node keeps up to ``TRACKERS`` requests in flight, one per flit, and
stalls its issue port when they are all in use.

Latency budget
--------------

The uncontended 128-byte ``dsm.ld`` is budgeted stage by stage as
below. A stage runs from the cycle a beat or flit enters it to the
cycle it enters the next one.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Stage
     - Cycles
   * - Command beat accepted to the first flit in the request agent's
       link register. The issue skid register and the injection queue
       are passed while empty, so neither adds a cycle.
     - 4
   * - Request router, link register to target ingress, with the
       output register after the buffer read
     - 5
   * - Target, ingress to response flit out (offer, grant and bank
       stages, and the register of the decoded read data)
     - 8
   * - Response router, with the output register after the buffer read
     - 5
   * - Response flit in to last lane on the warp response port
     - 3
   * - Three more flits, one per cycle
     - 3
   * - Total, against the target of 30
     - 28

These are budgets. The measured latency is given with the test results
of ``make test-top`` (``latency``).

The release of a ``cbar`` leaves the scope unit as a completion beat and
takes the warp response register in the next cycle. The request agent's
completion queue is passed while empty, so it adds no cycle, and the
budget from the last arrive to the release beat stays 12 cycles, against
the target of 20.

Timing at unit boundaries
-------------------------

Each unit of the block drives its outputs from registers, or from its
own registers through logic that arrives within 20% of the clock period
(375 ps at 533 MHz), and no input of a unit reaches one of its outputs
through logic. A unit may use an input from 30% of the period on, so a
path between two units leaves a tenth of the period for the wires and
the clock skew between them. The constraints file of ``syn/`` sets these
delays on every port of every unit, and no port is exempt. The send
arbiter of the request link, the steering of side commands and the merge
of their completions are part of the request agent. The target's
response merge keeps the credit count toward the response router and
drives the valid and the one-hot destination of each response flit from
registers, so a returned credit reaches no output in the same cycle. The
bulk engine takes the node's whole response stream and picks out its own
acknowledgments.

The node and the top level keep a little logic of their own between the
units. Every signal of it that ends at a unit or at a port of the block
is listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Signal
     - Between
     - Driven from
   * - Response credit return
     - response router, node
     - a register
   * - Request to the target's local port
     - local port merge, target
     - a two-entry register FIFO
   * - Local port and bulk read readies (``lmem_req_ready_o``)
     - local port merge, SM and bulk engine
     - a turn register and the merge's FIFO counts, gated by the own-rank
       hold of the request agent
   * - Local port and bulk read responses, and the target's response
       ready
     - local port merge, SM, bulk engine and target
     - a two-entry register FIFO that holds each response with its owner
   * - Local write to the scope unit's count
     - local port merge, scope unit
     - a register, one cycle after the write is taken
   * - Exit acknowledge, exit hold, exit to the control unit, exit busy
       and start
     - exit logic, SM, control unit and every source
     - registers, and for the acknowledge a decode of the exit state
       register
   * - Barrier waits of the node to the watchdog
     - node, control unit
     - a register

The node's busy, quiet and idle flags end in the registers of the exit
logic, and the rest of the node's outputs are wires. The one gate left
between units is the own-rank hold, which closes the local port in the
cycle it rises. A registered hold would let the merge take a local
request in that cycle, and the request could then pass an own-rank flit
on its way to the target's local queue.

Build configuration
===================

One configuration struct, ``cfg_t``, holds the build. The Makefile sets
its fields through defines.

.. list-table::
   :header-rows: 1
   :widths: 18 20 14 48

   * - Field
     - Define
     - Default
     - Range
   * - ``cluster_sms``
     - ``IMD_CLUSTER_SMS``
     - 16
     - 2 to 16, any value
   * - ``smem_kib``
     - ``IMD_SMEM_KIB``
     - 256
     - 64 to 256
   * - ``banks``
     - ``IMD_BANKS``
     - 32
     - 16 or 32
   * - ``trackers``
     - ``IMD_TRACKERS``
     - 64
     - 32 to 128
   * - ``mcast``
     - ``IMD_NO_MCAST`` clears it
     - 1
     - Multicast bulk copies
   * - ``fpamo``
     - ``IMD_NO_FPAMO`` clears it
     - 1
     - Floating-point atomics
   * - ``ecc``
     - ``IMD_NO_ECC`` clears it
     - 1
     - SECDED on every word

You select a build with ``make test CLUSTER_SMS=4 SMEM_KIB=64`` or
``make test FEATURES=-MCAST,-FPAMO,-ECC``. A feature left out generates
none of its logic and reads as 0 in ``FEATURES``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Feature left out
     - Behaviour
   * - ``MCAST``
     - A bulk copy whose rank mask has more than one bit completes with
       ``StUnsupported`` and sends nothing
   * - ``FPAMO``
     - ``AmoFAdd``, ``AmoFMin``, ``AmoFMax``, ``AmoHAdd2`` and
       ``AmoBAdd2`` fail every active lane with ``StUnsupported``
   * - ``ECC``
     - Banks are 32 bits wide, nothing is ever poisoned or corrected, and
       ``ECC_INJECT`` is inert

Synchronization, bulk copies and exit
=====================================

The units behind this chapter are specified here as the architecture
defines them. Each section says what the fabric does in this release.

Fences
------

``fence.rel`` and ``fence.acq`` take their scope from ``scope`` and have
the semantics given under `Ordering`_. Each completes with one beat
without data, with ``lane_status`` all ``StOk`` and ``warp_mask`` zero.
An acquire's ``status`` is ``StOk``. A release's ``status`` is
``StOk``, or the status of the first posted store or barrier update that
failed since the SM's previous release completion. A failure counts from
the cycle its acknowledgment reaches the node, or, for an issue check,
from the cycle its instruction sends its first flit. A release can
therefore also report a failure of a store accepted after it, when that
failure arrives before the release completes. A posted store or barrier
update that finds its word uncorrectable is reported only by the
target's kind-2 record, and the next release reports ``StOk`` for it.

The SM may keep issuing while fences are pending, and a fence never
holds the issue port.

Every write, atomic and barrier update carries the SM's current fence
epoch in its flit, and its acknowledgment returns it. The node counts
the writes in flight per destination and epoch:

* a write, atomic or barrier update from when it is sent until its
  acknowledgment, including those to the own rank,
* a local-port write against the own rank from its acceptance until the
  target has performed it,
* a bulk copy once against each of its destinations, from its issue
  until that destination's acknowledgment.

A release moves the SM into the other epoch only when every count of
that epoch is zero, and it completes when the counts of the epoch it left
are zero for every rank in its scope. A release therefore never skips a
write that an earlier release of narrower scope left behind. For example,
after a store to rank 2, a block release and a cluster release, the
cluster release completes only once the store is acknowledged. Releases
that reach the scope unit before the same epoch change form one batch. The batch waits
for the widest scope among them, and its beats leave one per cycle,
lowest warp first, all with the same ``status``. A release that reaches
the scope unit after the change waits for the next one.

A release waits for the writes that take the epoch it leaves. Each flit
takes the epoch current in the cycle the node forms it, at the earliest
2 cycles after the command beat and 1 cycle after the last beat of its
instruction are accepted, and a local-port write takes the epoch current
in the cycle after its acceptance. The epoch changes at the end of the
cycle in which the release reaches the scope unit, or later, once the
previous batch has completed and the other epoch's counts are zero. The
release reaches the scope unit at the earliest 4 cycles after it is
accepted and 3 cycles after the last earlier flit was sent. Writes
accepted after a release can therefore still take the epoch it leaves,
and they may then delay it. For example, when a release follows a store
of 4 flits at once, a store of 4 bytes per lane issued without gaps
takes the epoch the release leaves if it is accepted up to 5 cycles
after the release, and the new one if it is accepted 6 or more cycles
after it.

An acquire completes once every load and atomic that the SM accepted
before it has delivered its last response beat. Loads and atomics
accepted after it never delay it. An acquire batch forms when the
previous one has completed, from the acquires that have reached the
scope unit by then, and an acquire that reaches it later waits for the
next batch.

A device-scope release batch raises ``l1_drain_req_o`` once its counts
are zero and ``l1_drain_ack_i`` is low, lowers it when ``l1_drain_ack_i``
is high, and completes when ``l1_drain_ack_i`` is low again. A
device-scope acquire batch does the same with ``l1_inv_req_o`` and
``l1_inv_ack_i`` after its loads have returned. One handshake serves
every fence of a batch. Block and cluster scope never raise either
request.

The L1 is not reset with the block. A reset lowers both requests at once,
and after it a request rises only once its acknowledge has been seen
low, so an acknowledge left high from before the reset is never taken
for a new handshake. A request that a reset lowers before its
acknowledge has risen must not be acknowledged afterwards.

Apart from the time between an exit and the next launch (see `Block
exit`_), ``exit_status_o`` shows the status that the next release would
report.

Cluster barrier
---------------

``cbar.arrive.release`` first performs a cluster-scope release and
completes with one beat like a release, with ``op`` ``OpCbarArrive``. The
node counts the arrival when that beat leaves, and when the block's
arrivals reach the warp count loaded at launch, the node sends one
arrival to the cluster barrier and starts counting again from zero. When
every member of the cluster has arrived, the cluster's phase flips and
every member is released. Each warp must arrive once per phase.

``cbar.wait.acquire`` with ``phase`` *p* completes once the node's copy
of the cluster's phase bit differs from *p*, at once if that has already
happened, and then acts as a cluster-scope acquire. The phase bit is 0
after launch, and the arrival count and the phase are cleared while the
block is not live. The waits released by one phase flip, and those
found already released while the same acquire batch forms, complete
with one beat whose ``warp_mask`` names them and whose ``warp`` is the
lowest of them. A wait that completes at once also carries its own
warp in ``warp_mask``.

The cluster barrier keeps one arrival per SM and one phase per cluster.
Its members are the live SMs that share a cluster id, so clusters of 1,
2, 4, 8 and 16 SMs on any physical SMs run their barriers side by side
without meeting. The arrivals are combined in a tree of fan-in four with
a register at each level. Every member of a cluster is released in the
same cycle, 2 cycles after the cycle in which the last member's arrival
reaches the barrier, whatever the cluster's size. ``BLOCK_STATE`` shows
each block's phase and whether its arrival is waiting.

A member that exits while the others wait leaves the barrier with its
arrival, and the remaining members are released once they have all
arrived. A launch starts every member at phase 0 with no arrival.

Transaction barriers
--------------------

A transaction barrier is an 8-byte aligned word in shared memory.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 31:0
     - Pending bytes, signed
   * - 47:32
     - Pending arrivals
   * - 62:48
     - Arrival count, reloaded into pending arrivals when the phase flips
   * - 63
     - Phase

Software initializes a barrier with an ordinary store, for example
phase 0, arrival count *n*, pending arrivals *n* and pending bytes 0.
Each update is an indivisible 64-bit read-modify-write at the owning SM.

* ``txbar.expect`` adds ``bytes`` to pending bytes and counts one
  arrival. ``addr`` is the barrier's cluster address, which may name any
  rank.
* ``txbar.arrive`` counts one arrival.
* A store or bulk flit with ``txbar_en`` subtracts the bytes it wrote
  after its data has been performed, so the count never runs ahead of
  the data it stands for. A flit that fails at its target writes nothing
  and subtracts nothing.

Pending bytes may go negative when data lands before the expect. When an
update leaves pending arrivals and pending bytes both zero, the same
update flips the phase and reloads pending arrivals. A phase never
completes with bytes pending. Software must not count more arrivals per
phase than the arrival count.

The issuing node checks the barrier address of ``txbar.expect`` and
``txbar.arrive`` like an 8-byte lane (rank, range, alignment). Both are
posted and count toward release fences like stores. The target
acknowledges each of them, and each store with ``txbar_en``, only after
its barrier update has been performed. The acknowledgment carries
``StOk``, ``StExited`` or ``StRange`` (a barrier past ``SMEM_KIB``), and a
barrier found uncorrectable sets the ``poison`` bits of the barrier's two
words in the acknowledgment of the flit that carried the update.

The target may combine the byte counts of consecutive store or bulk
flits for one barrier into one update, up to four flits and never across
a 128-byte boundary of the data or the last flit of a copy. Combining
changes how often the barrier is written, not its values at the
completion of a phase, because every phase flip still needs both counts
at zero.

``txbar.wait`` with ``phase`` *p* names a barrier in the SM's own memory
by the offset in ``addr`` bits 17:0. It completes once the barrier's
phase bit differs from *p*, at once if it already does. Otherwise the
warp is parked, up to one wait per warp. A wait reads the barrier in the
same pipeline as the updates, and waits park and flips wake at
write-back in pipeline order. A wait therefore returns at once if an
update ahead of it has flipped the phase, and is otherwise woken by the
first later update that flips it, so no flip is missed. All warps woken
by one flip complete with one beat whose ``warp_mask`` names them, and
``warp`` names the lowest of them. Warps completed in the same cycle with
the same status may share a beat, for example when the response port
stalls. A wait whose offset is out of range or not a multiple of 8
completes at once with ``StRange`` or ``StAlign``.

A wait enters the target's local queue, so it reads the barrier after
every earlier store, barrier update and local-port write of the SM to its
own memory. A parked wait holds no tracker and no response slot.

An update or wait that finds the barrier word uncorrectable writes
nothing, is logged with kind 2, and wakes every warp parked on that
barrier with ``StPoison``, because the barrier can never complete. The
wake therefore comes with the next barrier operation that reads the
word, and the arrivals or bytes still due to the phase make sure that
one comes.

Bulk copies and multicast
-------------------------

``dsm.bulk`` copies ``bytes`` bytes from ``source_offset`` in the SM's
own memory to offset ``addr`` bits 17:0 in the memory of every rank in
``rank_mask``. A mask with more than one bit is a multicast, which needs
``MCAST``. The SM's own rank may be in the mask. With ``txbar_en`` each
destination counts the bytes it receives into its barrier at ``txbar``.

The node checks the arguments in this order before it sends anything,
and a failed check completes the copy with that status.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Status
     - Condition
   * - ``StUnsupported``
     - More than one rank in the mask in a build without ``MCAST``
   * - ``StBulkArgs``
     - Empty mask, size 0 or above 64 KiB, an offset or the size not a
       multiple of 16, or ``txbar`` not a multiple of 8 (with ``txbar_en``)
   * - ``StRank``
     - A rank in the mask is at or past the cluster size
   * - ``StRange``
     - The source or destination range, or the barrier (with
       ``txbar_en``), runs past ``SMEM_KIB`` KiB

Each node runs up to 8 copies at once. A copy counts from the
acceptance of its command beat until the first cycle in which its
completion beat is valid on the warp response port. While 8 copies are
counted, ``issue_ready_o`` stays low on the command beat of a ninth, which
waits at the issue port until a copy completes. The ready does not depend
on the beat in the same cycle, so while 8 copies are counted the command
beat of any other instruction is taken one cycle after it is first
presented.
The copy reads its source in 128-byte packets through its target's local
queue, so it reads behind every earlier write of the SM to its own
memory, whichever port that write took. The node keeps up to five packet
reads ahead of the flits it sends. It sends the packets on the bulk
channel. Every destination packet of 128 bytes is sent as up to four
flits, each with the byte mask of the 16-byte chunks it carries, and the
last flit of the copy is marked. The source and destination offsets may
differ by any multiple of 16. Copies of one node may interleave, and no
order between them or with the node's ordered requests is kept except
through a barrier or a fence. A source word read with poison is written
to the destination as zero with good check bits, so the destination holds
no poison, and the copy completes with ``StPoison``.

A multicast flit is forked to all its destinations in one cycle, once the
request network holds an output credit for it at every one of them. A
multicast that overlaps an older waiting multicast holds no credit until
that one has forked, so two multicasts from different sources never wait
on each other. Bulk flits from one source to one destination arrive in the
order they were sent, multicast or not.

Each target serves the bulk flits it receives in arrival order. After
the last flit of a copy, the target sends one bulk acknowledgment for
that source and copy, once every flit of the copy from that source has
written all its words, merges included, and every barrier update that
counts their bytes has been performed. The acknowledgment
carries ``StOk`` or the first failing status of any flit of the copy at
that target (``StExited`` or ``StRange``). The copy
completes with one beat (``op`` ``OpBulk``, ``last`` set, and
``lane_status`` equal to ``status`` in every lane) when every destination
has acknowledged it. Its ``status`` is the status of a failed check, or
``StPoison``, or the first failing status among the acknowledgments in
the order they arrived, or ``StOk``. Copies that finish together
complete in any order.

A copy that passes its checks counts once against each of its physical
destinations, in the epoch current at the check, and each acknowledgment
releases that count.

Block exit
----------

The SM raises ``exit_req_i`` after the block's last instruction has been
accepted, and issues nothing more for that block on either port. An SM
issues no DSM instruction between its block's exit and its next launch.
The node keeps the exited block's cluster id, size and rank map, so such
an instruction would be served by the SMs then live with that cluster
id. The exit proceeds in this order.

#. The node waits until its own trackers, bulk copies and fences are
   empty and every acknowledgment count is zero.
#. Every source then holds its new ordered requests to this SM, and
   every copy to this SM that has not begun. A copy has begun once its
   first packet has been sent, and a multicast copy is held whole.
#. Requests already sent and copies already begun are served.
#. When no source has anything outstanding toward this SM and its
   target is idle, the target becomes exited, the block leaves the live
   state and ``exit_ack_o`` rises, all in the same cycle.
#. The hold ends in that cycle, so the held requests and copies go on
   and fail with ``StExited``.

Exiting as soon as the target's ingress queues are empty would not be
enough, because a request can still be in the request network. With
these steps a peer's access either completes before the exit or fails
after it, and a multicast copy reaches the exiting SM whole or fails
there whole, with one acknowledgment either way. The hold stands for 3
cycles before the sources are checked. Every source registers the hold,
so a request can still be sent in the cycle the hold begins, and the
third cycle lets that request show as outstanding before the check.

``exit_status_o`` is ``StOk``, or the status of the first posted error
not yet reported by a release. It is valid while ``exit_ack_o`` is high.
``exit_ack_o`` falls in the cycle after ``exit_req_i`` falls.

The exit reports that status, so the next block does not see it again.
When the block leaves the live state, ``exit_status_o`` keeps the
exit's status until the SM is launched again, and the status that the
next release will report starts again from ``StOk``. A posted failure of
an access made before the first launch after reset is reported by the
first release of the block launched next. If the SM is launched again while
``exit_ack_o`` is still high, ``exit_status_o`` changes at the launch, so
you must read it before that.

Several SMs may exit at once, each on its own. An SM that requests exit
while it is not live passes through the same steps and is acknowledged.
``BLOCK_STATE`` bit 4 is set from the cycle after the request rises
until the acknowledge. Once the acknowledge has risen the SM can be
launched again, and the new block starts with empty counts and phase 0.

A reset ends every exit in progress, drops ``exit_ack_o`` and ends every
hold. An exit request that is still high after the reset is served as a
new request, which completes once the node has swept its memory.

Watchdog
--------

The watchdog watches every tracker, bulk copy, fence and exit of every
SM, and separately every parked barrier wait (``txbar.wait`` and
``cbar.wait.acquire``). An item that stays outstanding past its limit is
logged once with kind 6 and is not aborted. ``ERR_OFFSET`` names the
item. The item is logged again only if it ends and starts anew. Parked
waits have their own limit, ``WDOG_WAIT_LIMIT``, which is 0 (off) after
reset because software may wait long on purpose.

With a limit of *L* = 1024 x ``WDOG_LIMIT`` cycles, an item is logged
between *L* and 1.5 *L* cycles after it started, and the log shows it
at most 4 cycles later. The same holds for parked waits with
``WDOG_WAIT_LIMIT``. The bound holds for items that start at least 512 x
the limit field cycles after the limit was last written. An item that is
outstanding while the limit is 0 is logged between *L* and 2 *L* cycles
after the write that sets a new limit. ``WDOG_EXPIRED`` and
``WDOG_WAIT_EXPIRED`` show the SMs that have logged items still
outstanding.

Items that reach their limit in the same 512-cycle period are logged SM
by SM, lowest first, and within one SM trackers, copies, the fence, the
exit and then parked waits, each by index. The log counts every one of
them.

Flits
=====

Flits never appear at the ports of ``imd_top``. This section is for the
testbenches of the router, the target and the atomic unit.

A request flit carries 32 bytes of payload with its header beside it.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``dest``
     - 16
     - Destination physical SM, one-hot, or a mask on the bulk channel
   * - ``source``
     - 4
     - Requesting SM
   * - ``cluster``
     - 8
     - Requesting SM's cluster id
   * - ``op``
     - 3
     - ``req_op_e``
   * - ``amo``, ``wide``
     - 4, 1
     - Atomic function, and 64-bit atomic lanes
   * - ``sector``
     - 13
     - 32-byte sector, offset bits 17:5
   * - ``byte_en``
     - 32
     - Bytes written (stores), requested (loads) or words operated on
       (atomics)
   * - ``tag``
     - 7
     - Tracker index, by which the response is matched
   * - ``epoch``
     - 1
     - Fence epoch, echoed in the response
   * - ``txbar_en``, ``txbar``
     - 1, 15
     - Barrier offset in 8-byte units
   * - ``copy``, ``copy_last``
     - 3, 1
     - Bulk copy id and last flit of the copy
   * - ``data``
     - 256
     - Payload at byte positions

A store flit's ``data`` holds the written bytes at their positions. A
load flit's response carries the whole sector, with bytes not requested
set to zero. An atomic flit holds one operand per 32-bit or 64-bit word
at its position, and its response returns the old values there. A CAS
flit covers one 16-byte half of the sector, with the compare values in
``data[127:0]`` and the swap values in ``data[255:128]``, each at byte
offset mod 16.

A response flit has ``dest`` (requesting SM), ``source`` (responding SM),
``kind`` (``RspData`` for loads and atomics, ``RspAck`` for stores and
barrier updates, ``RspBulkAck`` once per copy), a flit-level ``status``
(``StOk``, ``StExited``, ``StRange`` or ``StUnsupported``), ``poison``
with one bit per 32-bit word, ``tag``, ``epoch``, ``copy`` and 256 bits
of ``data``.

The request network has an ordered channel (loads, stores, atomics and
barrier updates) and a bulk channel (bulk-copy data). Both networks keep
order per source, destination and channel, and lose or duplicate nothing.
Across sources, destinations or channels the order is free. When the
request network is idle, a flit reaches its target's ingress queue 4
cycles after the node sends it. Flits for the SM's own rank on the ordered channel bypass the network and
enter the target's local queue.
