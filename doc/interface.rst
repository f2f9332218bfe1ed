=============================
Greipstad-IFU interface
=============================

The top level is ``gsi_ifu``. It has one clock, one reset and six groups of ports:
the bundle port to decode, the execute port, the loader AXI4 slave, the external
fetch AXI4 master, the APB4 register slave and the Q-Channel. Timing rules and the
meaning of the bundle fields are given in the specification. This page lists what a
testbench sees at the pins and in the registers.

All ports are sampled and driven on the rising edge of ``i_clk``. "Idle" is the value
an output holds while ``i_rst_n`` is low, from the first clock edge of the reset on.
Valid and ready outputs are low in every cycle in which ``i_rst_n`` is low. An idle
value of "any" means the output is qualified by a valid that is low.


Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Parameter
     - Default
     - Meaning
   * - ``KEYSTREAM_EN``
     - 1
     - Keystream engine and key slots are present.
   * - ``DECOMP_EN``
     - 1
     - Dictionary decompressor is present.
   * - ``XIP_EN``
     - 1
     - Instruction cache, external fetch port and prefetcher are present.
   * - ``TCM_BANK_BYTES``
     - 65,536
     - Bytes in one TCM bank. The TCM holds two banks.
   * - ``TCM_BASE``
     - 0x0000_0000
     - First byte of the TCM, aligned to twice ``TCM_BANK_BYTES``.

The shipped combinations are listed under Builds in the specification.


Ports
=====

Clock and reset
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock of the IFU, the core, the AXI ports and the APB port.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.

Bundle port
-----------

.. list-table::
   :header-rows: 1
   :widths: 24 6 8 50 12

   * - Name
     - Dir
     - Width
     - Meaning
     - Idle
   * - ``o_bundle_valid``
     - out
     - 1
     - A bundle is presented.
     - 0
   * - ``i_bundle_ready``
     - in
     - 1
     - Decode takes the bundle.
     -
   * - ``o_bundle_addr``
     - out
     - 32
     - Byte address of the header parcel.
     - any
   * - ``o_bundle_len``
     - out
     - 4
     - Length in parcels, 2 to 9.
     - any
   * - ``o_bundle_header``
     - out
     - 16
     - Header parcel as fetched.
     - any
   * - ``o_bundle_slot``
     - out
     - 4 x 32
     - Slot i in bits 32i+31 to 32i, compressed slots expanded. Slots that
       are not present are zero.
     - any
   * - ``o_bundle_slot_valid``
     - out
     - 4
     - Bit i set when slot i is present.
     - any
   * - ``o_bundle_pred_next``
     - out
     - 32
     - Predicted byte address of the next bundle.
     - any
   * - ``o_bundle_fault``
     - out
     - 3
     - Fault code: 0 none, 1 bus error, 2 key, 3 region, 4 loop, 5 illegal
       encoding, 6 uncorrectable ECC error.
     - any

A bundle is delivered in a cycle in which ``o_bundle_valid`` and ``i_bundle_ready``
are high and ``i_exe_redirect`` is low. A bundle presented in the cycle of a redirect
is dropped by both sides. Once raised, ``o_bundle_valid`` and the fields stay stable
until the bundle is delivered or dropped by a redirect. ``o_bundle_valid`` does not
depend on ``i_bundle_ready`` in the same cycle. For a faulted bundle only
``o_bundle_addr`` and ``o_bundle_fault`` are defined.

A delivered bundle is unresolved from the next cycle up to and including the cycle in
which the execute port resolves it. ``o_bundle_valid`` stays low while 16 bundles are
unresolved.

Execute port
------------

.. list-table::
   :header-rows: 1
   :widths: 24 6 8 50 12

   * - Name
     - Dir
     - Width
     - Meaning
     - Idle
   * - ``i_exe_valid``
     - in
     - 1
     - Resolves the oldest unresolved bundle.
     -
   * - ``i_exe_redirect``
     - in
     - 1
     - Redirect the front end to ``i_exe_target``.
     -
   * - ``i_exe_target``
     - in
     - 32
     - Architectural next byte address. Used by a redirect and by training.
     -
   * - ``i_exe_taken``
     - in
     - 1
     - The resolved bundle's transfer was taken.
     -
   * - ``i_exe_train``
     - in
     - 1
     - Train the predictors with this resolve.
     -
   * - ``i_exe_again``
     - in
     - 1
     - The resolved bundle will be executed again.
     -
   * - ``i_exe_loop_save``
     - in
     - 1
     - Interrupt entry: save the loop stack and clear it.
     -
   * - ``i_exe_loop_restore``
     - in
     - 1
     - Interrupt return: load ``i_exe_loop_stack``.
     -
   * - ``i_exe_loop_stack``
     - in
     - 240
     - Loop stack to load, in the layout below.
     -
   * - ``o_loop_stack``
     - out
     - 240
     - Loop stack saved by the last ``i_exe_loop_save``.
     - 0
   * - ``i_wake``
     - in
     - 1
     - Wake event for a sleep or wait-for-frame bundle.
     -

The core must follow these rules, and testbench assertions check them:

* ``i_exe_valid`` is high only while at least one bundle is unresolved, and resolves
  them strictly in delivery order.
* ``i_exe_taken`` and ``i_exe_train`` count only with ``i_exe_valid``.
* ``i_exe_again`` is high only together with ``i_exe_valid`` and ``i_exe_redirect``.
* ``i_exe_redirect`` without ``i_exe_valid`` is a redirect not tied to a bundle, for
  example an interrupt.
* ``i_exe_loop_save`` and ``i_exe_loop_restore`` are high only with
  ``i_exe_redirect``, and never both. ``i_exe_loop_stack`` is sampled in the cycle of a
  restore.
* ``i_wake`` is a one-cycle event.

The loop stack ports carry three levels of 80 bits. Level 0 in bits 79:0 is the
outermost, and levels are filled from 0 upward. Within a level:

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 79
     - ``valid``
     - The level is active.
   * - 78
     - ``buffered``
     - Buffered flag of its loop setup.
   * - 77:47
     - ``start``
     - Parcel address (byte address bits 31:1) of the first body bundle.
   * - 46:16
     - ``loop_end``
     - Parcel address of the first parcel after the body.
   * - 15:0
     - ``count``
     - Iterations left, the current one included.

``o_loop_stack`` is loaded in the cycle after a save and holds its value until the
next save. The other fields of a level whose valid bit is clear are free in
``o_loop_stack``.

Loader AXI4 slave
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 52 12

   * - Name
     - Dir
     - Width
     - Meaning
     - Idle
   * - ``i_s_awid``
     - in
     - 4
     - Write ID.
     -
   * - ``i_s_awaddr``
     - in
     - 32
     - Write address.
     -
   * - ``i_s_awlen``
     - in
     - 8
     - Beats minus one.
     -
   * - ``i_s_awsize``
     - in
     - 3
     - Beat size, 0 to 3.
     -
   * - ``i_s_awburst``
     - in
     - 2
     - INCR or WRAP.
     -
   * - ``i_s_awvalid``
     - in
     - 1
     - Write address valid.
     -
   * - ``o_s_awready``
     - out
     - 1
     - Write address accepted.
     - 0
   * - ``i_s_wdata``
     - in
     - 64
     - Write data.
     -
   * - ``i_s_wstrb``
     - in
     - 8
     - Byte strobes.
     -
   * - ``i_s_wlast``
     - in
     - 1
     - Last beat of the burst.
     -
   * - ``i_s_wvalid``
     - in
     - 1
     - Write data valid.
     -
   * - ``o_s_wready``
     - out
     - 1
     - Write data accepted.
     - 0
   * - ``o_s_bid``
     - out
     - 4
     - Response ID.
     - any
   * - ``o_s_bresp``
     - out
     - 2
     - OKAY or SLVERR.
     - any
   * - ``o_s_bvalid``
     - out
     - 1
     - Write response valid.
     - 0
   * - ``i_s_bready``
     - in
     - 1
     - Write response accepted.
     -
   * - ``i_s_arid``
     - in
     - 4
     - Read ID.
     -
   * - ``i_s_araddr``
     - in
     - 32
     - Read address.
     -
   * - ``i_s_arlen``
     - in
     - 8
     - Beats minus one.
     -
   * - ``i_s_arsize``
     - in
     - 3
     - Beat size, 0 to 3.
     -
   * - ``i_s_arburst``
     - in
     - 2
     - INCR or WRAP.
     -
   * - ``i_s_arvalid``
     - in
     - 1
     - Read address valid.
     -
   * - ``o_s_arready``
     - out
     - 1
     - Read address accepted.
     - 0
   * - ``o_s_rid``
     - out
     - 4
     - Read ID.
     - any
   * - ``o_s_rdata``
     - out
     - 64
     - Read data.
     - any
   * - ``o_s_rresp``
     - out
     - 2
     - OKAY or SLVERR.
     - any
   * - ``o_s_rlast``
     - out
     - 1
     - Last beat.
     - any
   * - ``o_s_rvalid``
     - out
     - 1
     - Read data valid.
     - 0
   * - ``i_s_rready``
     - in
     - 1
     - Read data accepted.
     -

The slave serves the TCM only. Bytes are in little-endian order on the 64-bit bus.
The rules for bursts, errors and ordering are in `Loader slave behaviour`_.

External fetch AXI4 master
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 52 12

   * - Name
     - Dir
     - Width
     - Meaning
     - Idle
   * - ``o_m_arid``
     - out
     - 2
     - 0 and 1 for demand reads, 2 and 3 for prefetch reads.
     - any
   * - ``o_m_araddr``
     - out
     - 32
     - Byte address of the critical beat, 8-byte aligned.
     - any
   * - ``o_m_arlen``
     - out
     - 8
     - Always 3 (four beats).
     - any
   * - ``o_m_arsize``
     - out
     - 3
     - Always 3 (8 bytes).
     - any
   * - ``o_m_arburst``
     - out
     - 2
     - Always WRAP (2).
     - any
   * - ``o_m_arcache``
     - out
     - 4
     - Always 0010b.
     - any
   * - ``o_m_arprot``
     - out
     - 3
     - Always 100b (instruction, secure, unprivileged).
     - any
   * - ``o_m_arvalid``
     - out
     - 1
     - Read address valid.
     - 0
   * - ``i_m_arready``
     - in
     - 1
     - Read address accepted.
     -
   * - ``i_m_rid``
     - in
     - 2
     - Read ID.
     -
   * - ``i_m_rdata``
     - in
     - 64
     - Read data, ciphertext in an encrypted region.
     -
   * - ``i_m_rresp``
     - in
     - 2
     - Bit 1 set marks a bus error.
     -
   * - ``i_m_rlast``
     - in
     - 1
     - Last beat, expected on the fourth.
     -
   * - ``i_m_rvalid``
     - in
     - 1
     - Read data valid.
     -
   * - ``o_m_rready``
     - out
     - 1
     - High whenever ``i_rst_n`` is high.
     - 0

At most one read per ID is outstanding. Beats of different IDs can arrive in any order
and interleaved, and the beats of one read arrive in burst order. In a build without
``XIP_EN`` the master never raises ``o_m_arvalid``.

APB4 register slave
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 52 12

   * - Name
     - Dir
     - Width
     - Meaning
     - Idle
   * - ``i_psel``
     - in
     - 1
     - Select.
     -
   * - ``i_penable``
     - in
     - 1
     - Access phase.
     -
   * - ``i_pwrite``
     - in
     - 1
     - Write.
     -
   * - ``i_paddr``
     - in
     - 12
     - Byte offset of the register.
     -
   * - ``i_pwdata``
     - in
     - 32
     - Write data.
     -
   * - ``i_pstrb``
     - in
     - 4
     - Write strobes. Writes need all four.
     -
   * - ``i_pprot``
     - in
     - 3
     - Ignored.
     -
   * - ``o_prdata``
     - out
     - 32
     - Read data.
     - any
   * - ``o_pready``
     - out
     - 1
     - High whenever ``i_rst_n`` is high (no wait states).
     - 0
   * - ``o_pslverr``
     - out
     - 1
     - Error response.
     - 0
   * - ``o_irq``
     - out
     - 1
     - Interrupt, high while a bit of ``ECC_STATUS`` 4:0 is set whose bit in
       ``IRQ_ENABLE`` is set.
     - 0

Every transfer completes in its access phase. A write takes effect at the end of the
access phase, so a read in the next transfer returns the new value. A read returns the
value that the register held in the setup phase, so a status bit or a fault that
changes in the cycle of the access phase shows in the next read. The write rules under
`Access rules`_ are checked against the state in the access phase.

``o_irq`` is driven by a flop and is high in exactly the cycles in which ``ECC_STATUS``
and ``IRQ_ENABLE`` have a common bit set. For example, an event in cycle c with its
enable set raises ``o_irq`` in cycle c+1, and a write in cycle w that clears the last
such bit, or its enable, lowers it in cycle w+1. It is a level, cleared by software
through ``ECC_STATUS``.

Q-Channel
---------

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 52 12

   * - Name
     - Dir
     - Width
     - Meaning
     - Idle
   * - ``i_qreq_n``
     - in
     - 1
     - Quiesce request for the AXI master, asynchronous.
     -
   * - ``o_qaccept_n``
     - out
     - 1
     - Low once the request is accepted and no read is outstanding.
     - 0
   * - ``o_qdeny``
     - out
     - 1
     - Always low.
     - 0
   * - ``o_qactive``
     - out
     - 1
     - A demand miss waits for the master.
     - 0

The interface leaves reset in the stopped state. The handshake timing is given under
Quiesce in the specification.


Loader slave behaviour
======================

The slave takes INCR and WRAP bursts of 1 to 8 bytes a beat. A FIXED burst, a beat
size above 8 bytes, or a WRAP burst whose length is not 2, 4, 8 or 16 beats or whose
address is not aligned to the beat size gets SLVERR on every beat and changes nothing.
A beat outside the TCM gets SLVERR, and the other beats of the burst are served. A
write burst gets one response, SLVERR when any of its beats failed.

One write burst and one read burst are served at a time. Two full-strobe beats that
fill one 128-bit row are written together, and any other write to a row is a
read-modify-write. The write response is raised after the last row of the burst is
written, so a read that the loader issues after it has seen the response returns the
new data.

Every aligned 8-byte word of the TCM is stored with eight check bits, and the
specification's section Loader writes and reads gives the rules for partly written
words. At the port they add two cases of SLVERR: a write burst whose partly written
word holds an uncorrectable error (that word is left as it was, the rest of the burst
is written), and a read beat whose word is uncorrectable, which carries zero data. The
cycle costs of row writes and read beats do not change.

The slave takes no transfer while the TCM is initialized. Counting the first cycle
with ``i_rst_n`` high as cycle 0, it first accepts AW and AR in cycle 2,048 (256 with
8 KiB banks), and fetch first reads the TCM in that cycle too. After a write of 1 to
``ECC_CTRL.INIT`` in cycle t with the loader idle, AW, W and AR are refused from cycle
t+1 and accepted again from cycle t+2,049 (t+257). The specification's section
Initialization gives the rules when a row is still waiting for its write.


Registers
=========

The registers sit on the APB4 port at the offsets below. Offsets are byte offsets,
and bits 1:0 of ``i_paddr`` must be zero.

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 16 36

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4753_4901
     - Identification.
   * - 0x004
     - ``BUILD``
     - RO
     - by build
     - Build parameters.
   * - 0x008
     - ``CTRL``
     - RW
     - 0x0000_0006
     - Static mode, prefetch and loop buffer enables.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x0000_0003
     - Held, stopped and parked state.
   * - 0x010
     - ``FAULT_ADDR``
     - RO
     - 0
     - Address of the last faulted bundle.
   * - 0x014
     - ``FAULT_INFO``
     - RW1C
     - 0
     - Code of the last fault.
   * - 0x020 + 0x10 n
     - ``REGIONn_BASE``
     - RW*
     - 0
     - First page of region n (n = 0 to 3).
   * - 0x024 + 0x10 n
     - ``REGIONn_LIMIT``
     - RW*
     - 0
     - Last page of region n.
   * - 0x028 + 0x10 n
     - ``REGIONn_ATTR``
     - RW*
     - 0
     - Attributes of region n.
   * - 0x02C + 0x10 n
     - ``REGIONn_NONCE``
     - RW*
     - 0
     - Counter-mode nonce of region n.
   * - 0x060
     - ``CACHE_LOCK``
     - RW
     - 0
     - Way locks.
   * - 0x064
     - ``CACHE_INV``
     - WO
     - -
     - Cache invalidate.
   * - 0x068
     - ``CACHE_STATUS``
     - RO
     - 0
     - Invalidate in progress.
   * - 0x070
     - ``KEY_STATUS``
     - RO
     - 0
     - Key slot state.
   * - 0x074
     - ``KEY_ZEROIZE``
     - WO
     - -
     - Key zeroize.
   * - 0x078
     - ``KEY_SIZE``
     - RW
     - 0
     - Key size of each slot.
   * - 0x080, 0x084, 0x088, 0x08C
     - ``KEY0_W0`` to ``KEY0_W3``
     - WO
     - -
     - Key of slot 0.
   * - 0x090, 0x094, 0x098, 0x09C
     - ``KEY1_W0`` to ``KEY1_W3``
     - WO
     - -
     - Key of slot 1.
   * - 0x0B0
     - ``ECC_CTRL``
     - RW
     - 0x0000_0903
     - ECC check and scrub enables, scrub interval, initialization start.
   * - 0x0B4
     - ``ECC_STATUS``
     - RW1C
     - 0x0000_0100
     - ECC events, initialization busy, scrub pass count.
   * - 0x0B8
     - ``ECC_CE_COUNT``
     - RW
     - 0
     - Corrected words.
   * - 0x0BC
     - ``ECC_UE_ADDR``
     - RO
     - 0
     - Array and address of the first uncorrectable error.
   * - 0x0C0
     - ``ECC_INJECT``
     - RW
     - 0
     - Check-bit mask for the next loader row write.
   * - 0x0C4
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enables of the ECC events.
   * - 0x0C8
     - ``DICT_CTRL``
     - WO
     - -
     - Dictionary swap request.
   * - 0x0CC
     - ``DICT_STATUS``
     - RO
     - 0
     - Dictionary swap pending.
   * - 0x400 + 4 i
     - ``DICT[i]``
     - RW*
     - undefined
     - Word i of the active dictionary bank (i = 0 to 255).
   * - 0x800 + 4 i
     - ``DICT_ALT[i]``
     - RW
     - undefined
     - Word i of the alternate dictionary bank (i = 0 to 255).

Access rules
------------

Reads never fail on a mapped offset. Write-only registers read zero. The transfer gets
``o_pslverr`` and changes nothing in these cases:

* any access to an unmapped offset, or with ``i_paddr`` bits 1:0 not zero (read
  data zero),
* a write to a read-only register,
* a write with ``i_pstrb`` other than 1111b,
* a write to a RW* register (regions and dictionary) unless the Q-Channel is stopped
  and delivery is held (``STATUS.QSTOPPED`` and ``STATUS.HELD`` both set),
* a write to a key word of a slot that is loaded or zeroized,
* a write to ``KEY0_W3`` or ``KEY1_W3`` while its slot's ``KEY_SIZE`` bit is 0,
* a write to ``KEY_SIZE`` that changes the bit of a slot that has had a key word
  written since reset or is zeroized (the whole write is refused, also the other
  slot's bit),
* a write to ``DICT[i]`` or ``DICT_ALT[i]``, or a write to ``DICT_CTRL`` with bit 0
  set, while ``DICT_STATUS.PENDING`` is set.

Offsets 0x0D0 to 0x3FC and 0xC00 to 0xFFC are unmapped, as are the gaps of the table.

Write-one-to-clear bits change only where the written bit is 1, and the read-only
fields of a register with such bits ignore the write. The ECC registers are present in
every build, the cache bits included, which stay clear without ``XIP_EN``.

The registers of a unit that the build removes keep their offsets and access types,
so the first three cases above still get an error. They read zero, and a write that
passes those three cases changes nothing and gets no error, whatever the Q-Channel,
delivery or key state. This applies to ``DICT``, ``DICT_ALT``, ``DICT_CTRL`` and
``DICT_STATUS`` without ``DECOMP_EN``, the cache registers without ``XIP_EN``, and the
key registers without ``KEYSTREAM_EN``.

ID
--

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``ID``
     - RO
     - 0x4753_4901
     - Identifies the IFU.

BUILD
-----

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 0
     - ``KEYSTREAM_EN``
     - RO
     - parameter
     - Keystream engine present.
   * - 1
     - ``DECOMP_EN``
     - RO
     - parameter
     - Decompressor present.
   * - 2
     - ``XIP_EN``
     - RO
     - parameter
     - Cache and external port present.
   * - 15:3
     - reserved
     - RO
     - 0
     -
   * - 31:16
     - ``TCM_BANK_KIB``
     - RO
     - parameter
     - ``TCM_BANK_BYTES`` / 1,024 (64 by default).

CTRL
----

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 0
     - ``STATIC_ALL``
     - RW
     - 0
     - Static prediction mode everywhere.
   * - 1
     - ``PREFETCH_EN``
     - RW
     - 1
     - Prefetch enable. No effect without ``XIP_EN``.
   * - 2
     - ``LBUF_EN``
     - RW
     - 1
     - Loop buffer enable. While clear, buffered loops run from fetch.
   * - 31:3
     - reserved
     - RO
     - 0
     -

``CTRL`` can be written at any time. ``STATIC_ALL`` applies to blocks the FTG selects
after the write, and ``PREFETCH_EN`` to prefetches not yet issued. ``LBUF_EN`` applies
to loop setups cut from the cycle after the write and to the loop stack that a later
redirect restores. A capture, a replay or a live level is not changed by the write
(see Loop buffer enable in the specification). Software that needs exact timing writes ``CTRL`` while
delivery is held.

STATUS
------

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 0
     - ``HELD``
     - RO
     - 1
     - Delivery is held: after reset until the first redirect, or while
       parked.
   * - 1
     - ``QSTOPPED``
     - RO
     - 1
     - ``o_qaccept_n`` is low.
   * - 2
     - ``PARKED``
     - RO
     - 0
     - Parked on a sleep or wait-for-frame bundle.
   * - 31:3
     - reserved
     - RO
     - 0
     -

FAULT_ADDR and FAULT_INFO
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 16 10 10 48

   * - Register, bits
     - Name
     - Access
     - Reset
     - Meaning
   * - ``FAULT_ADDR`` 31:0
     - ``ADDR``
     - RO
     - 0
     - Byte address of the last delivered faulted bundle.
   * - ``FAULT_INFO`` 2:0
     - ``CODE``
     - RO
     - 0
     - Fault code of that bundle.
   * - ``FAULT_INFO`` 30:3
     - reserved
     - RO
     - 0
     -
   * - ``FAULT_INFO`` 31
     - ``VALID``
     - RW1C
     - 0
     - Set when a faulted bundle is delivered. Writing 1 clears it.

Every delivered faulted bundle loads ``ADDR`` and ``CODE`` and sets ``VALID``, also
when ``VALID`` was already set. Clearing ``VALID`` leaves ``ADDR`` and ``CODE`` as
they are. When a fault is delivered in the cycle of a clearing write, the fault wins
and ``VALID`` stays set.

REGIONn_BASE, REGIONn_LIMIT, REGIONn_ATTR, REGIONn_NONCE
--------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 16 10 10 48

   * - Register, bits
     - Name
     - Access
     - Reset
     - Meaning
   * - ``BASE`` 31:12
     - ``PAGE``
     - RW*
     - 0
     - First 4 KiB page of the region.
   * - ``BASE`` 11:0
     - reserved
     - RO
     - 0
     -
   * - ``LIMIT`` 31:12
     - ``PAGE``
     - RW*
     - 0
     - Last 4 KiB page of the region, inclusive.
   * - ``LIMIT`` 11:0
     - reserved
     - RO
     - 0
     -
   * - ``ATTR`` 0
     - ``EN``
     - RW*
     - 0
     - Region enabled.
   * - ``ATTR`` 1
     - ``STATIC``
     - RW*
     - 0
     - Static prediction mode.
   * - ``ATTR`` 2
     - ``ENC``
     - RW*
     - 0
     - External code in the region is encrypted.
   * - ``ATTR`` 3
     - ``KEY_SLOT``
     - RW*
     - 0
     - Key slot used for decryption.
   * - ``ATTR`` 31:4
     - reserved
     - RO
     - 0
     -
   * - ``NONCE`` 31:0
     - ``NONCE``
     - RW*
     - 0
     - Bits 63:32 of every counter block in the region.

For example, region 0 covering 0x8000_0000 to 0x8000_FFFF has ``BASE`` 0x8000_0000 and
``LIMIT`` 0x8000_F000. The region bits stay writable in every build. Without
``KEYSTREAM_EN`` no key slot is ever loaded, so an encrypted external region delivers
key faults.

CACHE_LOCK, CACHE_INV, CACHE_STATUS
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 16 10 10 48

   * - Register, bits
     - Name
     - Access
     - Reset
     - Meaning
   * - ``CACHE_LOCK`` 0
     - ``WAY0``
     - RW
     - 0
     - Way 0 takes no new lines.
   * - ``CACHE_LOCK`` 1
     - ``WAY1``
     - RW
     - 0
     - Way 1 takes no new lines.
   * - ``CACHE_INV`` 0
     - ``INV_LINE``
     - WO
     - -
     - Invalidate the line at the address in bits 31:5.
   * - ``CACHE_INV`` 1
     - ``INV_ALL``
     - WO
     - -
     - Invalidate every line. Wins over ``INV_LINE``.
   * - ``CACHE_INV`` 31:5
     - ``LINE``
     - WO
     - -
     - Line address for ``INV_LINE``.
   * - ``CACHE_STATUS`` 0
     - ``INV_BUSY``
     - RO
     - 0
     - Fills that an invalidate covered are still in flight.

An invalidate clears its lines at the end of the cycle after the write, so a lookup in
that cycle can still hit. ``INV_BUSY`` is set from the cycle after the write until
the last beat of every covered fill that had been issued on the bus by then has
reached the cache, and the specification gives the exact cycles under Invalidate and
zeroize. A prefetch read that waits behind a full line buffer keeps its beats in the
external port until the line before it is installed, so its beats reach the cache later
than the bus delivers them. A covered fill that has not been issued yet (for example
while the Q-Channel is not in its run state) does not hold ``INV_BUSY``.
A write to ``CACHE_INV`` while ``INV_BUSY`` is set is accepted and applied in the same
way. Locked lines still hit and are still invalidated.

KEY_STATUS, KEY_ZEROIZE, KEY_SIZE and the key words
---------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 16 10 10 48

   * - Register, bits
     - Name
     - Access
     - Reset
     - Meaning
   * - ``KEY_STATUS`` 1:0
     - ``LOADED``
     - RO
     - 0
     - Bit n set when slot n holds a complete key.
   * - ``KEY_STATUS`` 5:4
     - ``ZEROIZED``
     - RO
     - 0
     - Bit n set when slot n was zeroized.
   * - ``KEY_ZEROIZE`` 1:0
     - ``SLOT``
     - WO
     - -
     - Writing 1 to bit n zeroizes slot n.
   * - ``KEY_SIZE`` 1:0
     - ``SIZE``
     - RW
     - 0
     - Bit n set when slot n takes a 128-bit key, clear for an 80-bit key.
   * - ``KEY_SIZE`` 31:2
     - reserved
     - RO
     - 0
     -
   * - ``KEYn_W0`` 31:0
     - ``K31_0``
     - WO
     - -
     - Key bits k31 to k0.
   * - ``KEYn_W1`` 31:0
     - ``K63_32``
     - WO
     - -
     - Key bits k63 to k32.
   * - ``KEYn_W2`` 31:0
     - ``K95_64``
     - WO
     - -
     - Key bits k95 to k64 of a 128-bit slot. For an 80-bit slot, bits 15:0 are k79 to
       k64 and bits 31:16 are ignored.
   * - ``KEYn_W3`` 31:0
     - ``K127_96``
     - WO
     - -
     - Key bits k127 to k96 of a 128-bit slot.

A slot's size is fixed before its first key word. ``KEY_SIZE`` can be written at any
time, but a write that changes the bit of a slot that has had a key word written since
reset, or that is zeroized, gets ``o_pslverr`` and changes neither bit. A bit written
with its current value is never refused for the slot's state. A zeroize leaves the slot's
``KEY_SIZE`` bit as it is. After reset both slots are 80-bit slots, so firmware that
never writes ``KEY_SIZE`` sees the released behaviour.

A slot becomes loaded, and locked until reset, in the cycle after the last of its
words has been written since reset: three words (``W0`` to ``W2``) for an 80-bit slot
and four (``W0`` to ``W3``) for a 128-bit slot, in any order. Before that a word can be
written again, and the last write counts. A zeroize clears the key and any words written so far, sets
``ZEROIZED`` and clears ``LOADED``, and the slot stays locked until reset. A zeroize of
a slot that is already zeroized changes nothing. The key cannot be read back. The
keystream engine sees a zeroize in the cycle of the write, and the cache clears the
lines filled under the slot at the end of the cycle after it.

DICT, DICT_ALT, DICT_CTRL and DICT_STATUS
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 16 10 10 48

   * - Register, bits
     - Name
     - Access
     - Reset
     - Meaning
   * - ``DICT[i]`` 31:0
     - ``WORD``
     - RW*
     - undefined
     - Expansion of compressed index i, in the active bank.
   * - ``DICT_ALT[i]`` 31:0
     - ``WORD``
     - RW
     - undefined
     - Word i of the alternate bank, which becomes word i of the active bank
       at the next swap.
   * - ``DICT_CTRL`` 0
     - ``SWAP``
     - WO
     - -
     - Writing 1 arms a swap of the two banks. Writing 0 does nothing.
   * - ``DICT_CTRL`` 31:1
     - reserved
     - WO
     - -
     - Ignored.
   * - ``DICT_STATUS`` 0
     - ``PENDING``
     - RO
     - 0
     - A swap is armed and its exchange has not yet taken place.
   * - ``DICT_STATUS`` 31:1
     - reserved
     - RO
     - 0
     -

Neither bank is reset, and their words keep their values across a reset. ``DICT_ALT``
can be read and written in every Q-Channel and delivery state. A ``DICT_ALT`` write is
no configuration write, so it drops no loop capture. ``DICT_CTRL`` can be written in
every Q-Channel and delivery state and reads zero. A write to ``DICT_STATUS`` gets
``o_pslverr`` as for every read-only register.

A write of 1 to ``SWAP`` that completes in cycle c sets ``PENDING`` at the end of c.
The first ``i_exe_redirect`` sampled in a cycle t >= c exchanges the words of the two
banks at the end of t+1 and clears ``PENDING`` at the same edge. ``PENDING`` is
therefore set in cycles c+1 to t+1, and a read whose setup phase falls in those cycles
returns 1. Reset clears ``PENDING`` and prevents the exchange, also in cycle t+1. The
specification's section Dictionary swap gives the firmware sequence, and
`Dictionary swap and APB`_ below lists the accesses that meet a swap.

ECC_CTRL
--------

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 0
     - ``CHECK``
     - RW
     - 1
     - Error checking of the TCM and the cache. While clear, every word reads as
       clean, and nothing is corrected, retried, refused or recorded.
   * - 1
     - ``SCRUB``
     - RW
     - 1
     - Scrubber enable.
   * - 2
     - ``INIT``
     - WO
     - 0
     - Writing 1 starts a TCM initialization. Reads 0.
   * - 7:3
     - reserved
     - RO
     - 0
     -
   * - 11:8
     - ``INTERVAL``
     - RW
     - 9
     - The scrubber reads one row every 2^(n+1) cycles (2 to 65,536).
   * - 31:12
     - reserved
     - RO
     - 0
     -

A write with ``INIT`` set also writes the other fields. ``INIT`` is passed to the TCM
in the access phase of the write, and ``ECC_STATUS.INIT_BUSY`` reads 1 from a read whose
setup phase is the cycle after it. The specification's section Initialization gives
when the rows are written. A write of 1 while an initialization is pending or running
is accepted and starts nothing more.

ECC_STATUS
----------

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 0
     - ``TCM_CE``
     - RW1C
     - 0
     - A corrected TCM word was counted.
   * - 1
     - ``TCM_UE``
     - RW1C
     - 0
     - An uncorrectable TCM word was recorded.
   * - 2
     - ``CACHE_CE``
     - RW1C
     - 0
     - A corrected cache word was counted.
   * - 3
     - ``CACHE_UE``
     - RW1C
     - 0
     - An uncorrectable cache word was recorded.
   * - 4
     - ``SCRUB_PASS``
     - RW1C
     - 0
     - The scrubber completed a pass.
   * - 7:5
     - reserved
     - RO
     - 0
     -
   * - 8
     - ``INIT_BUSY``
     - RO
     - 1
     - The TCM is being initialized, or an initialization is pending.
   * - 15:9
     - reserved
     - RO
     - 0
     -
   * - 31:16
     - ``PASSES``
     - RO
     - 0
     - Completed scrub passes since reset, wrapping from 65,535 to 0.

Bits 4:0 are set by the events that the specification's section Registers and
interrupt lists, at the end of the cycle in which the event reaches the registers. An
event sets its bit also in the cycle of a write that clears it. The reset value shows
``INIT_BUSY``, which is set while the TCM is initialized after reset and reads 0 once it
is done, 2,048 cycles after reset (256 with 8 KiB banks).

ECC_CE_COUNT
------------

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 31:0
     - ``COUNT``
     - RW
     - 0
     - Corrected words, saturating at 0xFFFF_FFFF. A write of any value clears it.

Up to nine words can be counted in one cycle. A write clears the count at the end of
its access phase, and the words counted in that cycle are added after the clear, so the
next read returns them.

ECC_UE_ADDR
-----------

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 0
     - ``CACHE``
     - RO
     - 0
     - The word is in the cache. Clear for the TCM.
   * - 1
     - ``SCRUB``
     - RO
     - 0
     - The scrubber found the error.
   * - 2
     - reserved
     - RO
     - 0
     -
   * - 31:3
     - ``WORD``
     - RO
     - 0
     - Byte address bits 31:3 of the uncorrectable word.

The register is loaded by an uncorrectable error recorded in a cycle at whose end
``TCM_UE`` and ``CACHE_UE`` are both clear, counting a clearing write of that cycle
and not the error itself. It therefore holds the first uncorrectable error after both
bits were cleared, and an error in the cycle of the write that clears the last of them
is that first error. An error recorded while either bit stays set leaves the register
as it is. For a bundle delivered with fault 6, ``WORD`` is the bundle's address rounded
down to eight bytes, which is the word of its first parcel, and ``CACHE`` is set when
that address is outside the TCM. For every other source it
is the address of the first uncorrectable word that the source reports, for the cache
the external address of that word of the line.

ECC_INJECT
----------

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 15:0
     - ``MASK``
     - RW
     - 0
     - XORed into the 16 check bits of the next row that the loader writes. Bits 7:0
       belong to the lower word of the row.
   * - 31:16
     - reserved
     - RO
     - 0
     -

A nonzero mask is pending until the TCM writes a loader row with it, and the register
reads 0 from the cycle after that write. Writing 0 withdraws a pending mask. A write
in the cycle in which the TCM takes the old mask keeps the new one pending for the next
row. The specification's section Loader writes and reads says which writes take the
mask.

IRQ_ENABLE
----------

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 16 46

   * - Bits
     - Name
     - Access
     - Reset
     - Meaning
   * - 4:0
     - ``EVENTS``
     - RW
     - 0
     - Bit n set lets ``ECC_STATUS`` bit n raise ``o_irq``.
   * - 31:5
     - reserved
     - RO
     - 0
     -


Requests that meet
==================

The table gives the outcome wherever two requests can meet on one address or
resource. Where it says the order is free, a test must accept either order.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Meeting
     - Outcome
   * - Fetch and the loader on one TCM bank and half
     - See `TCM bank and row conflicts`_.
   * - Loader write to code that is already fetched
     - The IFU does not snoop. Bundles fetched before the write completes can
       carry the old bytes, so software redirects after its loads complete.
   * - Resolve and redirect in one cycle
     - The redirect is tied to the resolved bundle. That bundle trains if
       ``i_exe_train`` is set, every younger bundle is dropped, and the state
       is restored as in the specification.
   * - Redirect and a presented bundle in one cycle
     - The bundle is not delivered on either side.
   * - Execute redirect and front-end correction in one cycle
     - The execute redirect wins, and the correction is dropped with its
       bundle.
   * - Training and a BTB invalidate from predecode on one entry in one cycle
     - The training wins.
   * - Redirect while capturing
     - The capture is dropped. A buffered level left on the stack captures
       again at its next loop-back.
   * - Redirect while replaying
     - Replay stops, the capture is dropped, and the loop stack is restored
       as for any redirect. The fetch side restarts at the target.
   * - Redirect and wake in one cycle
     - The wake is taken first and the redirect after it (see Sleep and wake
       in the specification).
   * - Invalidate by line or all against a fill in flight to a covered line
     - The fill completes on the bus and still serves the bundle waiting for
       it, is not installed, and sets ``INV_BUSY`` until it completes. A new
       miss to the line issues a new read.
   * - Invalidate and a line install in one cycle on the same line
     - The invalidate wins and the line is not installed.
   * - Zeroize against a fill in flight under that slot
     - Every keystream entry of the slot is killed, a read issued in the same
       cycle included. The beats are accepted and dropped, the line is not
       installed, and a bundle that uses them gets the key fault.
   * - Zeroize and a key word write in one cycle
     - These are two APB transfers and cannot meet.
   * - Key word write to a loaded or zeroized slot
     - SLVERR, no change.
   * - Dictionary or region write outside the stopped and held state
     - SLVERR, no change.
   * - ``DICT``, ``DICT_ALT`` or ``SWAP`` write while a dictionary swap is
       pending
     - SLVERR, no change. See `Dictionary swap and APB`_.
   * - Execute redirect and a pending dictionary swap
     - See `Dictionary swap and APB`_.
   * - Dictionary or region write while a capture is held
     - The capture is dropped (see Sleep and wake in the specification).
   * - Fault delivered in the cycle of a ``FAULT_INFO`` clear
     - The fault wins.
   * - ECC event in the cycle of an ``ECC_STATUS`` write that clears its bit
     - The event wins, and the bit stays set. Other bits are cleared.
   * - Corrected words in the cycle of an ``ECC_CE_COUNT`` write
     - The count is cleared first and the words are added, so it holds the
       words of that cycle.
   * - Uncorrectable errors from several sources in one cycle
     - ``ECC_UE_ADDR`` takes the first in this order: a bundle delivered with
       fault 6, the fetch side, a loader write, a loader read, the scrubber.
       Every source sets its own status bit.
   * - ``ECC_INJECT`` write in the cycle in which the TCM takes the old mask
     - The old mask goes into that row write, and the written value is the next
       pending mask.
   * - Q-Channel request with fills outstanding
     - No new read is presented. The outstanding reads complete and are
       installed as usual, and ``o_qaccept_n`` falls after the last one.
   * - Cache miss while the Q-Channel is requested, stopped or exiting
     - The miss waits with ``o_qactive`` high and issues after the exit.
   * - Demand miss and prefetch ready to issue in one cycle
     - The demand miss goes first.
   * - Park on a sleep or wait-for-frame bundle, Q-Channel request or zeroize
       against a prefetch read that is allocated but not presented
     - The read is dropped in the first stopped cycle given under Prefetch in
       the specification and never goes on the bus. On a Q-Channel request a
       read that a lookup has joined is kept and presented after the exit,
       unless a redirect or a front-end correction has dropped the packets
       that joined it. On a zeroize the bytes of the dropped read deliver the
       key fault.
   * - The same stops against a prefetch read presented with ``i_m_arready``
       low
     - The read stays presented and unchanged until ``i_m_arready``. Its
       handshake is the only prefetch handshake from the first stopped cycle
       on.
   * - Prefetch read and the install of the previous line of its ID
     - The read can be presented first. Its beats are accepted and wait in the
       port until the line is installed or dropped.
   * - Fetch read, line write, correction write-back and scrub access on one
       cache data macro
     - See `Cache data macro conflicts`_.

Dictionary swap and APB
-----------------------

In this table c is the cycle in which the accepted write of 1 to ``DICT_CTRL.SWAP``
completes, and t >= c is the cycle of the first ``i_exe_redirect`` sampled from c on.
The banks are exchanged at the end of t+1. APB carries one transfer at a time, and
each takes a setup and an access cycle, so the transfer after one that completes in
cycle c completes in c+2 at the earliest. Writes are checked against ``PENDING`` in
their access phase, and reads return what was held in their setup phase.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access or event
     - Outcome
   * - Any transfer completing in c-2 or earlier
     - Served as if no swap were armed. A ``DICT_ALT`` write is accepted, and
       its word is among those that become active at the exchange.
   * - A transfer completing in c-1
     - Cannot occur: c-1 is the setup phase of the arming write.
   * - A transfer completing in c
     - This is the arming write. If ``PENDING`` is already set in c, it is a
       second ``SWAP`` (below).
   * - A transfer completing in c+1
     - Cannot occur: the next transfer has its setup phase in c+1 at the
       earliest.
   * - ``DICT`` or ``DICT_ALT`` write, or ``DICT_CTRL`` write with bit 0 set,
       completing in any cycle from c+2 to t+1
     - ``o_pslverr``, no change. This includes t and the exchange cycle t+1.
   * - ``DICT_CTRL`` write with bit 0 clear, completing in any cycle
     - No error, no change.
   * - ``DICT_STATUS`` write, completing in any cycle
     - ``o_pslverr``, no change (read-only register).
   * - ``DICT[i]`` or ``DICT_ALT[i]`` read completing in any cycle up to t+2
     - The word before the exchange: the old active word for ``DICT[i]``, the
       old alternate word for ``DICT_ALT[i]``. A read completing in t+2 has
       its setup phase in t+1, before the exchange edge.
   * - ``DICT[i]`` or ``DICT_ALT[i]`` read completing in t+3 or later
     - The exchanged words: ``DICT[i]`` returns the word that ``DICT_ALT[i]``
       held when the swap was armed, and ``DICT_ALT[i]`` the old active word.
   * - ``DICT_STATUS`` read completing in any cycle from c+2 to t+2
     - ``PENDING`` reads 1.
   * - ``DICT_STATUS`` read completing in t+3 or later
     - ``PENDING`` reads 0, unless a new swap was armed in t+2 or later.
   * - ``DICT_ALT`` write completing in t+2 or later
     - Accepted. It writes the alternate bank, which now holds the old active
       words.
   * - ``DICT`` write completing in t+2 or later
     - Accepted if the Q-Channel is stopped and delivery is held, and written
       into the active bank, which now holds the new words.
   * - Write of 1 to ``SWAP`` completing in t+2 or later
     - Arms a new swap with c = t+2 or later. A redirect in that cycle
       triggers it.
   * - Redirect in cycle c, in the cycle of the arming write
     - Triggers the swap (t = c). The banks are exchanged at the end of c+1,
       and ``PENDING`` is set in c+1 only. The next transfer completes in
       c+2 = t+2 at the earliest: a write is accepted, and a ``DICT_STATUS``
       read returns 1 because its setup phase was in c+1.
   * - Redirect in c-1 or earlier and none from c on
     - No exchange. The swap stays pending until a later redirect.
   * - Redirects in both t and t+1, or in several cycles from c on
     - Only the first triggers the exchange. A redirect in t+1 finds
       ``PENDING`` about to clear and triggers nothing, and a new swap can
       be armed in t+2 at the earliest.
   * - Second write of 1 to ``SWAP`` while ``PENDING`` is set
     - ``o_pslverr``, no change. The banks are exchanged once, at the first
       redirect from the first write on.
   * - ``i_rst_n`` low in any cycle from c+1 to t+1
     - ``PENDING`` clears at the end of that cycle and no exchange takes
       place, also when the reset cycle is t+1. A redirect sampled while
       ``i_rst_n`` is low is no redirect. Both banks keep their words.
   * - Any of the above without ``DECOMP_EN``
     - The four registers read zero and ``PENDING`` is never set. A
       full-strobe write to ``DICT``, ``DICT_ALT`` or ``DICT_CTRL`` gets no
       error and changes nothing. A ``DICT_STATUS`` write, a partial-strobe
       write and a misaligned access get ``o_pslverr``.

TCM bank and row conflicts
--------------------------

Each TCM half (the even or the odd packets of one bank) does one access a cycle, and
the TCM does at most one row write a cycle outside initialization. The requesters of a
half are served in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Order
     - Requester
     - Access
   * - 1
     - Initialization
     - One row write in all four halves.
   * - 2
     - Fetch
     - One row read.
   * - 3
     - Loader row operation
     - The read or the write of a row that a write burst has closed.
   * - 4
     - Loader read burst
     - One row read for one R beat.
   * - 5
     - Correction write-back
     - One full row write.
   * - 6
     - Scrubber
     - One row read or one full row write.

Fetch wins its half against every requester but initialization, during which fetch
issues no TCM read. A loader access waits while fetch reads the half it
needs, and proceeds in any cycle in which fetch does not use that half. It never waits
because of fetch to the other bank or to the other half, nor because of a correction
write-back or the scrubber. Fetch reads one row of a half per cycle, so a fetch and a
loader write to the same row cannot happen in one cycle. A fetch that reads a row
before the write sees the old bytes, and one after it the new bytes. Between the
loader's own write and read bursts on one half, the write goes first.

A correction write-back is written in a cycle in which no initialization is requested
or running, neither fetch nor the loader uses its half, and the loader has no row
write waiting anywhere in the TCM. The scrubber is served in a cycle in which no
initialization is requested or running, its half is used by neither fetch, the loader
nor a correction write-back, and no write-back is requested for that half. A scrub
write also waits while the loader has a row write waiting or any correction write-back
is requested. Neither ever delays fetch or the loader, and either may wait without
bound while fetch reads its half in every cycle.

Requests on one row:

- Every row write of the loader and every scrub write is broadcast in its own cycle,
  so the correction buffer drops its entry of that row and the scrubber drops a
  write-back that it still holds for it. A correction write-back is not broadcast.
- A correction or scrub write-back can land between the read and the write of a
  loader read-modify-write of the same row. The loader's write then carries the other
  word as the loader read it, so a correction made by the write-back in that word is
  undone. No written data is lost, and the error is found again later.
- Initialization clears every row, including those that the loader wrote before it.

Cache data macro conflicts
--------------------------

Each cache data macro (the even or the odd half of one way) does one access a cycle. A
fetch read reads its half in both ways, and the requesters of a macro are served in this
order:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Order
     - Requester
     - Access
   * - 1
     - Fetch
     - One row read.
   * - 2
     - Line writer
     - One row write of a half of the line it holds.
   * - 3
     - Correction write-back
     - One full row write.
   * - 4
     - Scrubber
     - One row read or one full row write.

The line writer holds a macro from the cycle after its start until it has written that
half, and writes it in the first cycle in which fetch does not read the half, so a fill
never waits for a write-back or the scrubber. A correction write-back is written in a
cycle in which fetch does not read its half and the line writer does not hold its
macro. The scrubber is served under the same conditions and only while no correction
write-back is requested for the same macro. A scrub read returns the row in the next
cycle. Requests to different macros are served in the same cycle, so a line write, a
write-back and a scrub access can all land in one cycle. Neither a write-back nor the
scrubber ever delays fetch or a fill, and either may wait without bound while fetch
reads its half in every cycle.

Requests on one line:

- Every row that the line writer or a scrub write-back writes is broadcast in its own
  cycle, and so is every line invalidation: the victim when a fill's writing starts, an
  ECC invalidate, and any invalidate through ``CACHE_INV`` or zeroize, which count for
  every line. The correction buffer then drops its entries of that row or line, and the
  scrubber drops a write-back or an invalidate that it still holds for it. A correction
  write-back is not broadcast.
- A correction or scrub write-back can be written in the cycle in which a fill's
  writing starts in the same set and way. The fill writes both halves later and
  overwrites it, so the line is installed as the external memory returned it.
- An ECC invalidate and a lookup of the same line in one cycle: the lookup hits and
  reads the line, which is clear from the next cycle.
- ECC invalidates of one line from the fetch and from the scrubber in one cycle: the
  line is cleared and, in a locked way, pinned once.
- An ECC invalidate of a locked line in the cycle in which an invalidate through
  ``CACHE_INV`` acts, on any line: the line is cleared and not pinned.
- An unlock of the way of a pinned line: the pin ends, and the line is placed by the
  usual victim rules when it is filled again.
