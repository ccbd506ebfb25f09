Ulundi-TSN interface specification
==================================

Ulundi-TSN is a single-port 10/25 Gb/s Ethernet end system with inline IEEE 802.1AE MACsec, eight transmit classes under an IEEE 802.1Q scheduled-traffic gate list with per-frame launch time, and a PTP hardware clock. The block has one clock (``clk``, 390.625 MHz, 2.56 ns) and one synchronous active-low reset (``rst_n``). Software reaches it through a 32-bit AXI4-Lite subordinate, the block reaches host memory through an AXI4 manager, and the line side is a 64-bit XGMII-style interface to a 25GBASE-R PCS.

This document gives everything that is seen at the ports and registers. Numbers that a test needs are given once, in the section that owns them.

Ports
-----

Every output is driven from a flop unless the table says otherwise. Inputs are sampled at the rising edge of ``clk``.

.. list-table:: Clock, reset, line and time pins
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 390.625 MHz clock, the 25GBASE-R word rate.
   * - ``rst_n``
     - in
     - 1
     - Hard reset, synchronous, active low. Must be held for at least 4 cycles.
   * - ``xgmii_txd``
     - out
     - 64
     - Transmit data, lane 0 in bits [7:0], lane 0 first on the wire.
   * - ``xgmii_txc``
     - out
     - 8
     - Transmit control, bit i for lane i.
   * - ``xgmii_tx_valid``
     - out
     - 1
     - Word valid. Always 1 at 25 Gb/s. At 10 Gb/s it is 1 in phases 0 and 2 of a free-running modulo-5 counter, so two words in five.
   * - ``xgmii_rxd``
     - in
     - 64
     - Receive data, lane 0 in bits [7:0].
   * - ``xgmii_rxc``
     - in
     - 8
     - Receive control.
   * - ``xgmii_rx_valid``
     - in
     - 1
     - Word valid from the PCS. A word with this bit low is ignored.
   * - ``capture_in``
     - in
     - 2
     - Asynchronous capture inputs. A rising edge records time now (see Time pins). Each level must last at least 2 cycles (5.12 ns) to be seen for sure.
   * - ``pps_out``
     - out
     - 1
     - Pulse per second, high for the first PPS_WIDTH_NS nanoseconds of every second of time now. Driven from a flop.
   * - ``periodic_out``
     - out
     - 2
     - Periodic outputs, edges placed on the exact nanosecond of time now. Driven from flops.
   * - ``irq_tx``, ``irq_rx``, ``irq_sys``
     - out
     - 1 each
     - Level interrupts. Each is the OR of its cause register ANDed with its mask register.

.. list-table:: AXI4 manager (prefix ``m_axi_``)
   :header-rows: 1
   :widths: 30 8 8 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``awid``, ``arid``, ``bid``, ``rid``
     - out/in
     - 6
     - IDs 0x00 to 0x1F belong to the transmit DMA and 0x20 to 0x3F to the receive DMA.
   * - ``awaddr``, ``araddr``
     - out
     - 40
     - Byte address.
   * - ``awlen``, ``arlen``
     - out
     - 8
     - Beats minus one, at most 15.
   * - ``awsize``, ``arsize``
     - out
     - 3
     - Always 3'b100 (16 bytes).
   * - ``awburst``, ``arburst``
     - out
     - 2
     - Always INCR.
   * - ``wdata``, ``rdata``
     - out/in
     - 128
     - Data. Byte address a is in bits [8(a mod 16)+7 : 8(a mod 16)].
   * - ``wstrb``
     - out
     - 16
     - Byte strobes.
   * - ``wlast``, ``rlast``
     - out/in
     - 1
     - Last beat.
   * - ``bresp``, ``rresp``
     - in
     - 2
     - SLVERR and DECERR are errors. EXOKAY is treated as OKAY.
   * - ``*valid``, ``*ready``
     - 
     - 1
     - AXI4 handshakes for AW, W, B, AR and R.

No burst crosses a 4 KB boundary. Reads may return out of order across IDs and interleaved across IDs. The block holds ``m_axi_rready`` and ``m_axi_bready`` low from the first clock edge that samples ``rst_n`` low up to the first edge that samples it high, so both are also low in the first cycle after the hard reset. At all other times both are high.

.. list-table:: AXI4-Lite subordinate (prefix ``s_axil_``)
   :header-rows: 1
   :widths: 30 8 8 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``awaddr``, ``araddr``
     - in
     - 16
     - Byte address. Bits [1:0] are ignored.
   * - ``wdata``, ``rdata``
     - in/out
     - 32
     - Data.
   * - ``wstrb``
     - in
     - 4
     - Byte strobes. A register with a side effect acts when any strobe is set.
   * - ``bresp``, ``rresp``
     - out
     - 2
     - OKAY, SLVERR for a refused write, DECERR for an unmapped address.
   * - ``*valid``, ``*ready``
     - 
     - 1
     - AXI4-Lite handshakes for AW, W, B, AR and R.

The register block handles one transaction at a time, in the order the address handshakes complete. When a read and a write are offered in the same cycle they are taken alternately. Reads and writes are not reordered, so a read that is issued after a write's response sees that write. All ready signals are low while ``rst_n`` is low. A refused write has no effect other than the status bits its register names.

Registers
---------

Registers are 32 bits wide. RW registers read back what was written, a write of an RO register is ignored and gets OKAY, W1C bits are cleared by writing 1, W registers read as zero, and SC bits clear themselves. Reserved bits read as zero. Reset values are zero unless stated. Plain registers and W1C bits honour the byte strobes. ADJ_PPB, STEP_NS and SLEW_NS take the whole word when any strobe is set. A field written with an encoding the table does not list (OFFSET 3, VALIDATE_FRAMES 3) is refused with SLVERR. A handshake completes in the cycle in which its valid and ready are both high, and w is that cycle of the last address or data handshake of a write.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x554C5453.
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000.
   * - 0x0008
     - CTRL
     - RW
     - [0] TX_ENABLE, [1] RX_ENABLE, [2] RATE_10G, [4] TX_SOFT_RESET (SC), [5] RX_SOFT_RESET (SC). A write that changes RATE_10G while TX_ENABLE or RX_ENABLE is 1 is refused with SLVERR. The soft-reset bits read 1 until the reset has finished.
   * - 0x000C
     - STATUS
     - RO
     - [0] TX_IN_RESET, [1] RX_IN_RESET, [2] SWEEP_BUSY.
   * - 0x0010
     - TX_LATENCY
     - RO
     - Release-to-SFD latency L in cycles.
   * - 0x0014
     - MAX_FRAME
     - RW
     - Longest accepted receive frame in bytes as it is on the wire, SecTAG and ICV included and FCS excluded. Reset value 2028.
   * - 0x0018
     - SWEEP_CYCLES
     - RO
     - Length of the counter sweep after hard reset, in cycles (1024).
   * - 0x0020
     - IRQ_TX_CAUSE
     - W1C
     - [0] completion written, [1] bus error, [2] completion ring full.
   * - 0x0024
     - IRQ_TX_MASK
     - RW
     - Same bits as IRQ_TX_CAUSE.
   * - 0x0028
     - IRQ_RX_CAUSE
     - W1C
     - [0] completion written, [1] bus error, [2] frame dropped for lack of a buffer, [3] overrun.
   * - 0x002C
     - IRQ_RX_MASK
     - RW
     - Same bits as IRQ_RX_CAUSE.
   * - 0x0030
     - IRQ_SYS_CAUSE
     - W1C
     - [0] PN exhausted, [1] gate-list change cancelled, [2] gate-list error, [3] key install refused, [4] capture 0, [5] capture 1, [6] PPS, [7] MAC merge verification failed (VERIFY_STATUS has become FAILED). Bits 4 and 5 are set by every edge that is captured, including an edge that sets OVERRUN. Bit 6 is set in every cycle in which ``pps_out`` rises.
   * - 0x0034
     - IRQ_SYS_MASK
     - RW
     - Same bits as IRQ_SYS_CAUSE. Bit 7 is reserved and reads 0 in this release.

Clock registers
~~~~~~~~~~~~~~~

The clock keeps PTP time (48-bit seconds, 30-bit nanoseconds, 32-bit fraction of a nanosecond) and a flat nanosecond count with the same fraction. A write to INCR_NS, ADJ_PPB, STEP_NS, SLEW_NS or a write of PHC_CTRL.SET is an adjustment. Its write response is held until the adjustment has reached time now, so the next register access sees it.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0100
     - TIME_FRAC
     - RO
     - Reading this register takes a snapshot of time now and returns its fraction. The snapshot is time now of the cycle after the one in which the read's address handshake completes.
   * - 0x0104
     - TIME_NS
     - RO
     - Nanoseconds of the snapshot.
   * - 0x0108
     - TIME_SEC_L
     - RO
     - Seconds [31:0] of the snapshot.
   * - 0x010C
     - TIME_SEC_H
     - RO
     - Seconds [47:32] of the snapshot.
   * - 0x0110
     - INCR_FRAC
     - RW
     - Fraction of the increment. Reset 0x8F5C28F6. A write does not change the increment in use. A write that would put {INCR_NS, INCR_FRAC} outside the increment range is refused with SLVERR.
   * - 0x0114
     - INCR_NS
     - RW
     - [7:0] whole nanoseconds of the increment, reset 2. A write applies {INCR_NS, INCR_FRAC} as the new increment. A write that would put it outside the increment range is refused with SLVERR, so the only value taken is 2. INCR_NS and INCR_FRAC read back what was written, also after an ADJ_PPB write.
   * - 0x0118
     - ADJ_PPB
     - W
     - Signed rate offset in parts per billion. The increment becomes the nominal 2.56 ns times (1 + ppb / 10^9), rounded to the nearest 2^-32 ns. A value outside +/-1,000,000 is refused with SLVERR.
   * - 0x011C
     - STEP_NS
     - W
     - Signed step in nanoseconds, added to both time formats. A step must not take time now below zero.
   * - 0x0120
     - SLEW_NS
     - W
     - Signed amount in nanoseconds, added evenly over SLEW_CYCLES cycles.
   * - 0x0124
     - SLEW_CYCLES
     - RW
     - Duration of a slew in cycles. Reset 1. A write of 0 is refused with SLVERR.
   * - 0x0128 to 0x0134
     - SET_FRAC, SET_NS, SET_SEC_L, SET_SEC_H
     - RW
     - Time loaded by PHC_CTRL.SET. A SET with SET_NS of 10^9 or more is refused with SLVERR, and the enable bits of that write are not taken either.
   * - 0x0138
     - PHC_CTRL
     - RW
     - [0] SET (SC), [4] CAP0_EN, [5] CAP1_EN, [6] PPS_EN, [7] PER0_EN, [8] PER1_EN.
   * - 0x013C
     - PHC_STATUS
     - RO
     - [0] ADJUST_PENDING, always 0 when read (see below). [1] PER0_ERROR and [2] PER1_ERROR, set while PERn_EN is 1 and the settings of output n are out of range.
   * - 0x0140 to 0x0148
     - CAP0_NS, CAP0_SEC_L, CAP0_SEC_H
     - RO
     - Nanoseconds and seconds [31:0] and [47:32] of the capture held for ``capture_in[0]``. They do not change while CAP_STATUS.CAP0_EVENT is 1.
   * - 0x0150 to 0x0158
     - CAP1_NS, CAP1_SEC_L, CAP1_SEC_H
     - RO
     - The same for ``capture_in[1]``.
   * - 0x0160
     - PER0_START_NS
     - RW
     - [29:0] nanoseconds of the first rising edge of ``periodic_out[0]``, below 10^9.
   * - 0x0164
     - PER0_START_SEC_L
     - RW
     - Seconds [31:0] of the first rising edge.
   * - 0x0168
     - PER0_START_SEC_H
     - RW
     - [15:0] seconds [47:32] of the first rising edge. The seconds must be below 2^33, so this field must be 0 or 1.
   * - 0x016C
     - PER0_PERIOD_NS
     - RW
     - Period in nanoseconds, at least PER0_WIDTH_NS + 4.
   * - 0x0170
     - PER0_WIDTH_NS
     - RW
     - High time in nanoseconds, at least 4.
   * - 0x0180 to 0x0190
     - PER1_START_NS, PER1_START_SEC_L, PER1_START_SEC_H, PER1_PERIOD_NS, PER1_WIDTH_NS
     - RW
     - The same for ``periodic_out[1]``.
   * - 0x01A0
     - CAP_STATUS
     - W1C
     - [0] CAP0_EVENT, a capture of ``capture_in[0]`` is held and unread. [1] CAP0_OVERRUN, an edge of ``capture_in[0]`` was captured while CAP0_EVENT was 1 and its time was lost. [2] CAP1_EVENT and [3] CAP1_OVERRUN, the same for ``capture_in[1]``.
   * - 0x01A4
     - PPS_WIDTH_NS
     - RW
     - [29:0] high time of ``pps_out`` in nanoseconds, 4 to 999,999,996. Reset 100,000,000. A value outside that range is refused with SLVERR.

The increment range is the set of increments that ADJ_PPB can give, from the value for -1,000,000 ppb to the value for +1,000,000 ppb, both included:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Bound
     - {INCR_NS, INCR_FRAC}, in 2^-32 ns
     - Nanoseconds
   * - Lowest
     - 0x2_8EB4634A (10,984,121,162)
     - 2.5574400
   * - Nominal
     - 0x2_8F5C28F6 (10,995,116,278)
     - 2.5600000
   * - Highest
     - 0x2_9003EEA2 (11,006,111,394)
     - 2.5625600

The check uses the value after the byte strobes are applied. A refused write changes neither register and starts no adjustment. To load an increment, you write INCR_FRAC and then write 2 to INCR_NS. Because INCR_NS can only hold 2, the check of an INCR_FRAC write never depends on the order of your writes.

ADJUST_PENDING is 1 inside the block from the write of an adjustment until the adjustment has reached time now. The register block accepts no access in that time, because it holds the write response, so a read of PHC_STATUS always returns 0 in this bit. You learn that an adjustment has reached time now from its write response.

A write to PERn_START_NS, PERn_START_SEC_L, PERn_START_SEC_H, PERn_PERIOD_NS or PERn_WIDTH_NS while PERn_EN is 1, and a write to PPS_WIDTH_NS while PPS_EN is 1, is refused with SLVERR. To change an output, clear its enable, write the new values and set the enable again.

The settings of a periodic output are in range when START_NS is below 10^9, START_SEC_H is 0 or 1, WIDTH_NS is at least 4 and PERIOD_NS is at least WIDTH_NS + 4. The registers accept any value, and PERn_EN can always be set. While PERn_EN is 1 with settings out of range, PHC_STATUS.PERn_ERROR is 1 and the output stays low.

Transmit ring registers
~~~~~~~~~~~~~~~~~~~~~~~

Class c has its descriptor ring registers at 0x0200 + 32c. A ring is a circular array of SIZE entries of 64 bytes. Software writes entries and then moves TAIL past them. The DMA moves HEAD past each entry once it no longer needs it from memory. The ring is empty when HEAD equals TAIL, so it holds at most SIZE - 1 entries. HEAD can pass a descriptor before its gather buffers have been read, so a buffer stays in use until the frame's completion record has been written.

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 68

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - ADDR_L
     - RW
     - Ring base address [31:6]. Bits [5:0] read as zero.
   * - +0x04
     - ADDR_H
     - RW
     - [7:0] ring base address [39:32].
   * - +0x08
     - SIZE
     - RW
     - [15:0] entries, 2 to 65535.
   * - +0x0C
     - HEAD
     - RO
     - [15:0] next entry that the DMA will parse. Entries from HEAD on may already have been prefetched.
   * - +0x10
     - TAIL
     - RW
     - [15:0] one past the last entry software has written.
   * - +0x14
     - CTRL
     - RW
     - [0] ENABLE, [1] LAUNCH (launch-time release for this class), [2] QBV (the gate list controls this class), [3] CBS (credit-based shaper).

The DMA fetches descriptors of a ring only while its ENABLE and CTRL.TX_ENABLE are 1. Descriptors that it has already fetched are still parsed and their frames admitted after ENABLE has been cleared, so HEAD can move on until it reaches the last fetched entry or an inline frame whose entries were not all fetched (see "Transmit reads and line rate").

ADDR_L, ADDR_H and SIZE can be written only while ENABLE is 0 and HEAD equals TAIL. Otherwise the write is refused with SLVERR. A SIZE outside 2 to 65535 or at or below TAIL, and a TAIL at or above SIZE, are refused in the same way. The value judged is the register value that the write would leave, after its byte strobes. A TX soft reset sets HEAD and TAIL to 0.

The transmit completion ring is one ring of 32-byte records shared by all classes.

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 68

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0300
     - TXC_ADDR_L
     - RW
     - Ring base address [31:5]. Bits [4:0] read as zero.
   * - 0x0304
     - TXC_ADDR_H
     - RW
     - [7:0] ring base address [39:32].
   * - 0x0308
     - TXC_SIZE
     - RW
     - [15:0] records, 2 to 65535.
   * - 0x030C
     - TXC_HEAD
     - RW
     - [15:0] next record software will read.
   * - 0x0310
     - TXC_TAIL
     - RO
     - [15:0] one past the last record written. It moves only after the write response of the record's burst.
   * - 0x0314
     - TXC_COALESCE
     - RW
     - [15:0] cycles a record may wait to join a burst (see below). 0 writes each record as soon as a write ID is free.

TXC_ADDR_L, TXC_ADDR_H and TXC_SIZE can be written only while CTRL.TX_ENABLE is 0, TXC_HEAD equals TXC_TAIL, and every record that the block has taken from the scheduler has been written (TXC_TAIL has reached every record taken). A write at another time, a TXC_SIZE outside 2 to 65535 or at or below TXC_TAIL, and a TXC_HEAD at or above TXC_SIZE are refused with SLVERR. The value judged is the register value that the write would leave, after its byte strobes. The block sees its own progress one cycle late, so a write in the cycle in which TXC_TAIL reaches the last record taken is also refused. A record that waits in the scheduler and has not been taken does not hold the write back, and it is written to the ring as configured when it is taken. Configure the completion ring before you enable transmission. A TX soft reset sets TXC_HEAD and TXC_TAIL to 0.

TXC_COALESCE counts the cycles in which the oldest unwritten record waits while no burst is being written. The count starts again while the data of a burst is written, so a record that is taken during a burst, also one that ``m_axi_wready`` holds up, can wait for the rest of that burst and then TXC_COALESCE cycles more. Records that reach a 4 KB boundary or the end of the ring, so that no later record can join their burst, are written without waiting.

The ring holds at most TXC_SIZE - 1 unread records. The block counts a record against the ring when it takes the record from the scheduler, before the record is written. The ring is therefore full once TXC_SIZE - 1 records lie between TXC_HEAD and the last record taken, including records that still wait to join a burst. Completions then wait inside the block, and decisions stop once the completion queue is full (see "Release rules"). IRQ_TX_CAUSE[2] is set in the first cycle in which a record waits because the ring is full. It is set again only after the ring has had room in between.

A write response error on a burst of records sets IRQ_TX_CAUSE[1]. Its records are not written again, and TXC_TAIL moves past them.

Transmit buffering
~~~~~~~~~~~~~~~~~~

Frames wait for release in the page store. Each class has 64 records. A record is held by every frame of the class that the DMA has admitted and the scheduler has not yet released or rejected, error records included. Classes are released in strict priority, class 7 highest.

The DMA admits a frame into its class before it issues any read of the frame's buffers. Admission takes one record and the pages of the frame. A class can take the frame when it holds fewer than 64 records and the page rule of "Page store" lets it take the pages. A class that cannot take the next frame of its ring is full. Admission is the only point at which the DMA waits for a class, so every byte the DMA reads has a place in the page store, and ``m_axi_rready`` stays high.

Ring selection
^^^^^^^^^^^^^^

The DMA parses one descriptor at a time from the descriptors it has prefetched. It chooses the ring in strict priority, class 7 highest, among the rings that have a prefetched descriptor whose entries have all returned (see "Transmit reads and line rate") and whose class has a free record. A ring whose last admission was refused is skipped until its class has room for the pages of that frame. The length is known only once the descriptor has been read, so the DMA reads the descriptor first and then asks for admission. When the class is full, the descriptor stays at the head of its ring, HEAD does not move, and the DMA goes on with the other rings. A ring whose frame was refused fetches no further descriptor blocks until that frame is admitted. The DMA does not ask for admission for a ring whose class lacks only a free record, and such a ring keeps fetching until it holds 8 blocks (see "Transmit reads and line rate").

A full class therefore never holds up another ring. With one class full and its frames held by the scheduler, the other rings keep the rate that "Transmit reads and line rate" gives for their stream. Within a ring, frames are admitted, queued and completed in ring order. Between rings the order of admission is free, and it can differ from the order in which software moved the TAIL registers.

Strict priority also applies among rings that are not full. A class that always has room and always has a prefetched descriptor is served first, and the lower classes get the remaining DMA rate. The order in which rings get their descriptors prefetched is given in "Transmit reads and line rate".

A TX soft reset drops every frame that the DMA has admitted and the scheduler has not yet released or rejected, queued or not, together with its pages and its record. No completion record is written for such a frame.

Receive ring registers
~~~~~~~~~~~~~~~~~~~~~~

Receive ring r (0 to 3) has its registers at 0x0400 + 64r. Each ring has a buffer ring of 16-byte buffer descriptors and a completion ring of 32-byte records.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - BUF_ADDR_L
     - RW
     - Buffer ring base [31:4]. Bits [3:0] read as zero.
   * - +0x04
     - BUF_ADDR_H
     - RW
     - [7:0] buffer ring base [39:32].
   * - +0x08
     - BUF_SIZE
     - RW
     - [15:0] buffer descriptors, 2 to 65535.
   * - +0x0C
     - BUF_HEAD
     - RO
     - [15:0] next buffer descriptor the DMA will read. It moves when the descriptor's data has arrived.
   * - +0x10
     - BUF_TAIL
     - RW
     - [15:0] one past the last buffer descriptor posted.
   * - +0x14
     - CPL_ADDR_L
     - RW
     - Completion ring base [31:5]. Bits [4:0] read as zero.
   * - +0x18
     - CPL_ADDR_H
     - RW
     - [7:0] completion ring base [39:32].
   * - +0x1C
     - CPL_SIZE
     - RW
     - [15:0] records, 2 to 65535.
   * - +0x20
     - CPL_HEAD
     - RW
     - [15:0] next record software will read.
   * - +0x24
     - CPL_TAIL
     - RO
     - [15:0] one past the last record written.
   * - +0x28
     - CTRL
     - RW
     - [0] ENABLE.
   * - +0x2C
     - DROPS
     - RO
     - [31:0] frames for this ring discarded because it had no posted buffer. Cleared by an RX soft reset.

BUF_ADDR_L, BUF_ADDR_H and BUF_SIZE belong to the buffer ring, and CPL_ADDR_L, CPL_ADDR_H and CPL_SIZE to the completion ring. These base addresses and sizes can be written only while ENABLE is 0 and the ring they belong to is empty. The buffer ring is empty when BUF_HEAD equals BUF_TAIL and the DMA holds no buffer of the ring, that is no descriptor read in flight, no prefetched descriptor and no current buffer that frames are packed into. The completion ring is empty when CPL_HEAD equals CPL_TAIL and no record of the ring is waiting to be written. A BUF_SIZE at or below BUF_TAIL and a CPL_SIZE at or below CPL_TAIL are refused too, as are sizes outside 2 to 65535 and a BUF_TAIL or CPL_HEAD at or above its ring's size. Every refused write answers SLVERR and changes nothing.

The DMA keeps the buffers it has fetched while a ring is disabled (see "Requests that meet"), so a buffer ring that has taken a frame since the last RX soft reset is never empty, and its base and size can be changed only after an RX soft reset. An RX soft reset sets both heads and both tails of every receive ring to 0 and lets go of every buffer and record, so every receive ring is empty after it.

.. list-table:: Receive steering
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0500
     - RX_PCP_MAP
     - RW
     - Bits [2p+1:2p] give the ring of VLAN-tagged frames with PCP p.
   * - 0x0504
     - RX_DEFAULT_RING
     - RW
     - [1:0] ring of untagged frames.
   * - 0x0508
     - RX_WC_TIMEOUT
     - RW
     - [15:0] cycles after which a partly filled write-combining buffer is written. Reset 256. Below 128 the partly filled bursts of short frames on four rings can use up the write IDs, and the receive path no longer keeps line rate.

PTP frames (EtherType 0x88F7, directly or behind one VLAN tag, found after decryption) always go to ring 0. A VLAN tag is a C-tag, TPID 0x8100. An S-tagged frame (0x88A8) counts as untagged for the steering, FLAGS.VLAN and the PTP test.

Scheduler registers
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 58

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0600
     - CBS_CLASS
     - RW
     - [2:0] class of shaper 0, [10:8] class of shaper 1.
   * - 0x0610, 0x0620
     - CBSn_IDLE_SLOPE
     - RW
     - Unsigned. Credit gained per cycle while the class waits, in 2^-16 bytes.
   * - 0x0614, 0x0624
     - CBSn_SEND_SLOPE
     - RW
     - Unsigned. Credit lost per cycle while the class sends, in 2^-16 bytes.
   * - 0x0618, 0x0628
     - CBSn_HI_CREDIT
     - RW
     - Signed upper credit limit in bytes, 0 to 2^31 - 1. A write of a negative value is refused with SLVERR.
   * - 0x061C, 0x062C
     - CBSn_LO_CREDIT
     - RW
     - Signed lower credit limit in bytes, -2^31 to 0. A write of a positive value is refused with SLVERR.
   * - 0x0800
     - GCL_ADMIN_BASE_NS
     - RW
     - [29:0] admin base time, nanoseconds.
   * - 0x0804
     - GCL_ADMIN_BASE_SEC_L
     - RW
     - Admin base time, seconds [31:0].
   * - 0x0808
     - GCL_ADMIN_BASE_SEC_H
     - RW
     - [15:0] admin base time, seconds [47:32].
   * - 0x080C
     - GCL_ADMIN_CYCLE_NS
     - RW
     - Admin cycle time in nanoseconds, 1 to 10^9. A list runs only with 22 or more (see "Cycles and entries").
   * - 0x0810
     - GCL_ADMIN_EXT_NS
     - RW
     - Admin cycle-time extension in nanoseconds, 0 to 2^32 - 1.
   * - 0x0814
     - GCL_ADMIN_LEN
     - RW
     - [7:0] entries in the admin list, 1 to 128.
   * - 0x0818
     - GCL_ADMIN_GATES
     - RW
     - [7:0] gate states while no list is running.
   * - 0x081C
     - GCL_COMMIT
     - W
     - Writing 1 commits the admin list (see "Gate list").
   * - 0x0820
     - GCL_STATUS
     - RO/W1C
     - [0] PENDING (RO), [1] CANCELLED (W1C), [2] ERROR (W1C), set by a refused commit, [3] RUNNING (RO), set from the first list change on.
   * - 0x0830
     - GCL_OPER_BASE_NS
     - RO
     - [29:0] admin base time that the operational list was committed with, nanoseconds.
   * - 0x0834
     - GCL_OPER_BASE_SEC_L
     - RO
     - The same, seconds [31:0].
   * - 0x0838
     - GCL_OPER_BASE_SEC_H
     - RO
     - [15:0] the same, seconds [47:32].
   * - 0x083C
     - GCL_OPER_CYCLE_NS
     - RO
     - Cycle time of the operational list.
   * - 0x0840
     - GCL_OPER_LEN
     - RO
     - [7:0] entries in the operational list.
   * - 0x1000 + 8n
     - GCL_ADMIN_GATES_n
     - RW
     - [7:0] gate states of admin entry n (0 to 127), bit c for class c, 1 open.
   * - 0x1004 + 8n
     - GCL_ADMIN_INTERVAL_n
     - RW
     - Time interval of admin entry n in nanoseconds.
   * - 0x1400 + 8n
     - GCL_OPER_GATES_n
     - RO
     - [7:0] gate states of operational entry n.
   * - 0x1404 + 8n
     - GCL_OPER_INTERVAL_n
     - RO
     - Time interval of operational entry n, as committed.

The sign of a CBSn_HI_CREDIT or CBSn_LO_CREDIT write is taken from the value after the byte strobes are applied, so a write of byte 3 alone can be refused. A refused write leaves the register and the shaper unchanged and sets no status bit or interrupt cause. Zero is accepted in both registers.

The OPER registers and the operational entries read back the list in force, as committed, including entries that the cycle time cuts off. They read as zero until the first list change, and operational entries at or above GCL_OPER_LEN read as zero. An operational entry read is answered by the scheduler and takes up to four cycles more than other register reads. A commit with GCL_ADMIN_LEN outside 1 to 128, a cycle time outside 1 to 10^9, a base time with nanoseconds of 10^9 or more, or seconds of 2^33 or more is refused with SLVERR, sets ERROR and IRQ_SYS_CAUSE[2], and changes nothing (a pending change stays pending). A commit of a list that breaks the bounds of "Cycles and entries", a cycle time of 1 to 21 ns included, is answered with OKAY and refused when the list has been checked, with ERROR and IRQ_SYS_CAUSE[2] as well (see "List change"). After the hard reset the admin list is cleared to zero over 128 cycles, and gate-list accesses wait until that has finished. GCL_ADMIN_GATES resets to zero, so every gate of a Qbv class is closed until GCL_ADMIN_GATES is written or a list runs.

MAC merge registers
~~~~~~~~~~~~~~~~~~~

The MAC merge registers set up frame preemption (see "Frame preemption"). Their fields follow the MAC merge objects of IEEE Std 802.3, clause 30.14, and the frame preemption parameters of IEEE Std 802.1Q-2022.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0700
     - MM_CTRL
     - RW
     - [0] ENABLE, preemption enabled (aMACMergeEnableTx). [1] VERIFY_DISABLE (aMACMergeVerifyDisableTx). [5:4] ADD_FRAG_SIZE, the partner's addFragSize, 0 to 3.
   * - 0x0704
     - MM_CLASS_MAP
     - RW
     - [7:0] bit c set: class c is preemptable, clear: class c is express.
   * - 0x0708
     - MM_VERIFY_TIME
     - RW
     - [7:0] verifyTime in milliseconds, 1 to 128 (aMACMergeVerifyTime). Reset 10. A write of another value is refused with SLVERR.
   * - 0x070C
     - MM_OVERTAKE_LIMIT
     - RW
     - [15:0] express frames of one SC that may overtake a preemptable frame of that SC (see "Packet numbers within an SC"). Reset 0.
   * - 0x0710
     - MM_STATUS
     - RO
     - [0] ACTIVE, preemption active: ENABLE is 1 and VERIFY_STATUS is SUCCEEDED or DISABLED. [6:4] VERIFY_STATUS (0 INITIAL, 1 VERIFYING, 2 SUCCEEDED, 3 FAILED, 4 DISABLED). [8] TX_SUSPENDED, a preemptable frame is in progress.
   * - 0x0714
     - MM_HOLD_ADVANCE
     - RO
     - holdAdvance in nanoseconds, 0.
   * - 0x0718
     - MM_RELEASE_ADVANCE
     - RO
     - releaseAdvance in nanoseconds, 0.

The check of MM_VERIFY_TIME takes the whole 32-bit value after the byte strobes, so a value with a bit set above bit 7 is refused as well. The registers show a write at once, and the scheduler follows MM_CTRL and MM_CLASS_MAP from the first start position at which no preemptable frame is in progress (see "Mode changes and resets").

SA tables
~~~~~~~~~

The SA tables exist twice. Software writes the shadow copy, and a write of SA_COMMIT copies every entry that was written since the last commit (a dirty entry) into the active copy in one cycle. Reads return the shadow copy. The units use only the active copy.

.. list-table::
   :header-rows: 1
   :widths: 14 16 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x2000 + 16s
     - TX_SC_CTRL_s
     - RW
     - Transmit SC s (0 to 7): [0] ENABLE, [2:1] ENCODING_AN, [3] INCLUDE_SCI, [4] ES, [5] SCB, [6] CONFIDENTIALITY, [9:8] OFFSET (0 for 0 bytes, 1 for 30, 2 for 50). A MACsec frame of an SC with ENABLE 0 completes as NO_SA.
   * - 0x2004 + 16s
     - TX_SC_SCI_L_s
     - RW
     - SCI bits [31:0]. The SCI is transmitted most significant byte first.
   * - 0x2008 + 16s
     - TX_SC_SCI_H_s
     - RW
     - SCI bits [63:32].
   * - 0x2100 + 4k
     - TX_SA_k
     - RW
     - Transmit SA in slot k = 4s + a: [0] IN_USE, [5:4] SUITE (0 GCM-AES-128, 1 GCM-AES-256, 2 GCM-AES-XPN-128, 3 GCM-AES-XPN-256).
   * - 0x2200 + 16s
     - RX_SC_CTRL_s
     - RW
     - Receive SC s (0 to 15): [0] ENABLE, [9:8] OFFSET, the confidentiality offset its frames use (0 for 0 bytes, 1 for 30, 2 for 50).
   * - 0x2204 + 16s, 0x2208 + 16s
     - RX_SC_SCI_L_s, RX_SC_SCI_H_s
     - RW
     - SCI of the receive SC.
   * - 0x2300 + 4k
     - RX_SA_k
     - RW
     - Receive SA of SC s, AN a, at k = 4s + a: [0] IN_USE, [5:4] SUITE.
   * - 0x2400
     - SA_COMMIT
     - W
     - Writing 1 commits the shadow tables.
   * - 0x2404
     - SA_STATUS
     - RO/W1C
     - [0] COMMIT_BUSY (RO), [1] COMMIT_REFUSED (W1C).
   * - 0x2408
     - RX_SECY_CTRL
     - RW
     - [1:0] VALIDATE_FRAMES (0 Disabled, 1 Check, 2 Strict), [4] REPLAY_PROTECT. Reset: Strict, replay protection on.
   * - 0x240C
     - RX_REPLAY_WINDOW
     - RW
     - Replay window in packets.
   * - 0x2410
     - TX_PN_EXHAUSTED
     - RO
     - Bit k set when transmit SA k has used its last PN. A key install into slot k clears bit k.

A commit is refused as a whole, with SLVERR, COMMIT_REFUSED set and nothing copied, when a dirty SA entry has IN_USE set but its key slot holds no installed key in cycle w, the cycle of the last handshake of the SA_COMMIT write (see the key registers). The commit finishes within the register access, so COMMIT_BUSY always reads 0. Every commit that changes the IN_USE or SUITE field of a receive SA entry increments that entry's generation number, which frames in flight are checked against.

Key install
~~~~~~~~~~~

Keys are written into write-only storage. Key slot 4s + a is transmit SC s, AN a (0 to 31), and key slot 32 + 4s + a is receive SC s, AN a (32 to 95).

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x2500 + 4i
     - KEY_WORD_i
     - W
     - Key bits [32i+31:32i], i = 0 to 7. A 128-bit key uses words 0 to 3. The key is used with its bit 255 (or 127) as the first bit of the AES key.
   * - 0x2520
     - KEY_SSCI
     - W
     - SSCI for the XPN suites. Bits [31:24] are the first octet of the SSCI in the IV.
   * - 0x2524 + 4i
     - KEY_SALT_i
     - W
     - Salt bits [32i+31:32i], i = 0 to 2. Bit 95 is the first bit of the 12-octet salt, so KEY_SALT_2 [31:24] is its first octet.
   * - 0x2530, 0x2534
     - KEY_INIT_PN_L, KEY_INIT_PN_H
     - W
     - First PN of the SA (normally 1).
   * - 0x2538
     - KEY_INSTALL
     - W
     - [6:0] slot, [9:8] suite. Starts the install.
   * - 0x253C
     - KEY_STATUS
     - RO/W1C
     - [0] BUSY (RO), [1] DONE (W1C), [2] REFUSED (W1C).
   * - 0x2540
     - SA_PN_SELECT
     - RW
     - [6:0] slot whose next PN SA_PN_L and SA_PN_H return.
   * - 0x2544, 0x2548
     - SA_PN_L, SA_PN_H
     - RO
     - Next PN of the selected SA. A read of SA_PN_L takes a snapshot of the 64-bit value, and SA_PN_H returns its upper half. A receive SA that has accepted an XPN frame with PN 2^64 - 1 has a next PN of 2^64, which reads as 0. A slot that no install has loaded since the hard reset reads 1.

An install writes the key, SSCI and salt into the slot, derives H = E(K, 0) and H squared, and marks the slot installed. For a transmit slot it also loads the SA's next PN with KEY_INIT_PN, and for a receive slot the SA's next PN. This is the only way the next PN of an SA is set: table commits never change it, so an SA that is taken out of use and put back keeps counting and never repeats a PN under one key. An install into a slot whose active SA entry has IN_USE set, into the key slot of a preemptable frame in progress (see "State of a suspended frame"), into a slot of 96 or above, or while BUSY is set, is refused with SLVERR, REFUSED and IRQ_SYS_CAUSE[3]. A write to KEY_WORD, KEY_SSCI, KEY_SALT or KEY_INIT_PN while BUSY is set is refused with SLVERR only. DONE clears when the next install starts. KEY_WORD, KEY_SSCI and KEY_SALT read as zero and are cleared when an install completes. KEY_INIT_PN keeps its value.

Counters
~~~~~~~~

The block keeps 64-bit counters in two counter memories, one for the receive direction and one for the transmit direction. Every counter wraps to zero after 2^64 - 1. A frame that touches several counters updates all of them, and no count is lost at line rate in either direction. Software reads counter n at 0x4000 + 8n (low word) and 0x4004 + 8n (high word), n = 0 to 4095. A read of the low word takes a snapshot of the whole 64-bit counter, and a read of the high word of the same counter returns the snapshot's upper half. A high-word read of another counter reads that counter afresh. Writes to the window are ignored and get OKAY. Indexes that the tables below do not list read as zero. A read that gets no answer from the counter memories within 64 cycles of the end of the sweep returns SLVERR. With the traffic that the block is specified for, every read is answered within 32 cycles.

Receive counters
^^^^^^^^^^^^^^^^

The 802.1AE receive counters follow IEEE Std 802.1AE-2018, clause 10.7, and are placed per SecY, per receive SC and per receive SA as its SecY MIB module (IEEE8021-SECY-MIB) places them. The SC totals of InPktsOK, InPktsInvalid, InPktsNotValid, InPktsNotUsingSA and InPktsUnusedSA are the sums of the four SA counters of the SC. Every committed frame increments exactly one packet counter of the SecY, SC and SA tables below, except a frame with an FCS, length or code error, which increments only MAC counters. The receive rules table above gives the verdict of each frame. User data octets are the octets between the SecTAG and the ICV, confidentiality offset included (the frame length without FCS, minus 12, minus the SecTAG and the ICV).

.. list-table:: Receive SecY counters
   :header-rows: 1
   :widths: 12 22 66

   * - Index
     - Name
     - Increment
   * - 0x000
     - InPktsUntagged
     - 1 for a frame without SecTAG delivered in Check or Disabled mode (verdict UNTAGGED).
   * - 0x001
     - InPktsNoTag
     - 1 for a frame without SecTAG discarded in Strict mode.
   * - 0x002
     - InPktsBadTag
     - 1 for a frame discarded for a malformed SecTAG or a length that does not match its SL field.
   * - 0x003
     - InPktsUnknownSCI
     - 1 for a frame of an unknown SCI that is delivered (verdict NO_SA).
   * - 0x004
     - InPktsNoSCI
     - 1 for a frame of an unknown SCI that is discarded (Strict mode, or C = 1).
   * - 0x005
     - InPktsOverrun
     - 1 for a frame discarded whole because the receive buffer or the record queue lacked room when it started. Such a frame is also counted by the MAC counters, and by no other 802.1AE counter.

The MAC counters follow the MAC managed objects of IEEE Std 802.3-2022, clause 30.3.1, and the MAC merge counters (0x010 to 0x013) the MAC merge objects of clause 30.14. Their octet counts include the addresses and the FCS, and a frame is counted when the receive MAC passes it on, also when the SecY discards it later.

.. list-table:: Receive MAC counters
   :header-rows: 1
   :widths: 12 22 66

   * - Index
     - Name
     - Increment
   * - 0x008
     - RxFramesOK
     - 1 for a frame that the MAC passes on without FCS, length or code error. Overrun frames are included.
   * - 0x009
     - RxOctetsOK
     - The length of that frame from the destination address to the end of the FCS.
   * - 0x00A
     - RxFCSErrors
     - 1 for a frame with a bad FCS and no length or code error.
   * - 0x00B
     - RxLengthErrors
     - 1 for a frame with a length error and no code error.
   * - 0x00C
     - RxUndersize
     - 1 for a frame with a length error and no code error that is shorter than 64 bytes, FCS included.
   * - 0x00D
     - RxOversize
     - 1 for a frame with a length error and no code error that is 64 bytes or longer (longer than MAX_FRAME + 4, or cut off at 2,040 bytes).
   * - 0x00E
     - RxCodeErrors
     - 1 for a frame that ends with a code error (a control character inside the frame, a bad terminate, or a frame cut off by RX_ENABLE).
   * - 0x010
     - MACMergeFrameAssErrorCount
     - 1 for a frame in reassembly that is discarded with an assembly error, such as a continuation whose fragment count is not the next one expected.
   * - 0x011
     - MACMergeFrameSmdErrorCount
     - 1 for an mPacket rejected for an unknown SMD, or for an SMD-C that arrives while no frame is in reassembly.
   * - 0x012
     - MACMergeFrameAssOkCount
     - 1 for a preemptable frame that is reassembled from an initial fragment and one or more continuations and passed on.
   * - 0x013
     - MACMergeFragCountRx
     - 1 for a continuation received with a correct SMD-C and fragment count.

Every frame that the MAC passes on increments exactly one of RxFramesOK, RxFCSErrors, RxLengthErrors and RxCodeErrors, and a frame counted in RxLengthErrors also increments exactly one of RxUndersize and RxOversize. A frame that the MAC drops before its SFD (a broken preamble) and a frame ignored while RX_ENABLE is 0 or the sweep runs are not counted.

.. list-table:: Receive SC counters, SC s = 0 to 15, at 0x040 + 8s
   :header-rows: 1
   :widths: 12 22 66

   * - Index
     - Name
     - Increment
   * - +0
     - InPktsUnchecked
     - 1 for a frame delivered in Disabled mode without validation (verdict UNCHECKED).
   * - +1
     - InPktsDelayed
     - 1 for a frame with a valid ICV and a PN below the lowest acceptable PN, delivered without replay protection (verdict DELAYED).
   * - +2
     - InPktsLate
     - 1 for a frame discarded for a PN below the lowest acceptable PN with replay protection.
   * - +3
     - InOctetsValidated
     - The user data octets of a frame with a valid ICV (verdict OK or DELAYED) and E = 0.
   * - +4
     - InOctetsDecrypted
     - The user data octets of a frame with a valid ICV (verdict OK or DELAYED) and E = 1.

.. list-table:: Receive SA counters, SA k = 4s + a = 0 to 63, at 0x100 + 8k
   :header-rows: 1
   :widths: 12 22 66

   * - Index
     - Name
     - Increment
   * - +0
     - InPktsOK
     - 1 for a frame with a valid ICV and an acceptable PN (verdict OK).
   * - +1
     - InPktsInvalid
     - 1 for a frame with an ICV that is not valid, delivered in Check mode with C = 0 (verdict INVALID).
   * - +2
     - InPktsNotValid
     - 1 for a frame with an ICV that is not valid and is discarded, and for a frame with C = 1 discarded in Disabled mode.
   * - +3
     - InPktsNotUsingSA
     - 1 for a frame of a known SC whose SA is not in use (or changed in flight) that is discarded.
   * - +4
     - InPktsUnusedSA
     - 1 for the same case when the frame is delivered (verdict UNUSED_SA).

Transmit counters
^^^^^^^^^^^^^^^^^

The transmit SecY counters follow IEEE Std 802.1AE-2018, clause 10.7, placed in the same way, and the MAC merge counters (0x80A and 0x80B) the MAC merge objects of IEEE Std 802.3, clause 30.14. A frame is counted when the scheduler releases it to the SecY, a preemptable frame once at the release of its first segment. User data octets are FRAME_LEN - 12. The class counters count the completion records as the transmit DMA receives them from the scheduler, by the RING and STATUS fields of the record.

.. list-table:: Transmit SecY and MAC counters
   :header-rows: 1
   :widths: 12 22 66

   * - Index
     - Name
     - Increment
   * - 0x800
     - OutPktsUntagged
     - 1 for a frame sent without MACsec (FLAGS.MACSEC = 0).
   * - 0x801
     - OutPktsTooLong
     - Never incremented. A frame too long for the SecY is refused earlier as DESC_ERROR, because FRAME_LEN is at most 1,996.
   * - 0x808
     - TxFramesOK
     - 1 for every frame sent.
   * - 0x809
     - TxOctetsOK
     - The length of that frame on the wire from the destination address to the end of the FCS: FRAME_LEN + 4, plus 8 for the SecTAG, 8 for an SCI and 16 for the ICV of a MACsec frame.
   * - 0x80A
     - MACMergeFragCountTx
     - 1 for every continuation sent, that is every mPacket that a frame needs beyond its first because it was preempted.
   * - 0x80B
     - MACMergeHoldCount
     - 1 every time a hold of the preemptable MAC comes into force (a Set-And-Hold-MAC operation while no hold is in force).

.. list-table:: Transmit SC counters, SC s = 0 to 7, at 0x840 + 8s
   :header-rows: 1
   :widths: 12 22 66

   * - Index
     - Name
     - Increment
   * - +0
     - OutOctetsProtected
     - The user data octets of a MACsec frame of an SC with CONFIDENTIALITY = 0.
   * - +1
     - OutOctetsEncrypted
     - The user data octets of a MACsec frame of an SC with CONFIDENTIALITY = 1. The octets inside the confidentiality offset are counted here as well.

.. list-table:: Transmit SA counters, SA k = 4s + a = 0 to 31, at 0x880 + 8k
   :header-rows: 1
   :widths: 12 22 66

   * - Index
     - Name
     - Increment
   * - +0
     - OutPktsProtected
     - 1 for a MACsec frame sent on the SA with CONFIDENTIALITY = 0.
   * - +1
     - OutPktsEncrypted
     - 1 for a MACsec frame sent on the SA with CONFIDENTIALITY = 1.

.. list-table:: Transmit class counters, class c = 0 to 7, at 0x980 + 8c
   :header-rows: 1
   :widths: 12 22 66

   * - Index
     - Name
     - Increment
   * - +0
     - TxClassSent
     - 1 for a completion record of class c with STATUS OK.
   * - +1 to +7
     - TxClassLate, TxClassGate, TxClassTooLong, TxClassNoSA, TxClassBusError, TxClassDescError, TxClassAborted
     - 1 for a completion record of class c with STATUS 1 to 7 in that order (the counter at +s counts STATUS s).

The SC and AN of a transmit frame are those of its release, the same that its SecTAG carries. The CONFIDENTIALITY bit is that of the active SC table entry in the release cycle (see "Wire length").

Counter resets and the sweep
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Only the hard reset clears the counters. After ``rst_n`` goes high, both counter memories are written with zero one row per cycle for SWEEP_CYCLES (1024) cycles while STATUS.SWEEP_BUSY reads 1. A counter read that is offered during the sweep waits and is answered after the sweep, so it returns zero unless a frame has been counted since. Receive input is ignored during the sweep, so no receive frame is counted. The scheduler takes no decision until the sweep has ended, whatever CTRL.TX_ENABLE says (see "Release rules" for the first cycle). No transmit frame is released or completed during the sweep, so every one is counted, and you can enable transmission and post frames as soon as the reset has ended. The transmit DMA fetches and admits frames meanwhile, and they wait in their class queues. A launch-time frame whose launch position passes before the first decision completes as LATE when it is decided after the sweep. The TX and RX soft resets leave every counter, and every count still on its way to a counter memory, unchanged.

.. list-table:: Counter clearing
   :header-rows: 1
   :widths: 30 70

   * - Reset
     - Effect on the counters
   * - Hard reset
     - All counters read zero after the sweep.
   * - TX soft reset
     - None. A completion record that the reset clears before the transmit DMA has taken it from the scheduler is not counted.
   * - RX soft reset
     - None. The frame being received is dropped before it reaches a counter, and frames committed before the reset are counted. A frame that the MAC has passed on but that the reset clears before its commit is counted by the MAC counters only.

Memory structures
-----------------

All structures in host memory are little endian. Byte offset 0 of a structure is the lowest address. The packed structures ``tx_desc_t``, ``tx_cpl_t``, ``rx_bufdesc_t`` and ``rx_cpl_t`` of the package hold the same layouts with byte 0 in bits [7:0].

Transmit descriptor
~~~~~~~~~~~~~~~~~~~

.. list-table:: Transmit descriptor, 64 bytes
   :header-rows: 1
   :widths: 10 8 22 60

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0x00
     - 8 each
     - BUF0_ADDR to BUF3_ADDR
     - Byte addresses of up to four gather buffers, at 0x00, 0x08, 0x10 and 0x18. Any alignment. Bits above 39 must be zero.
   * - 0x20
     - 2 each
     - BUF0_LEN to BUF3_LEN
     - Buffer lengths in bytes, at 0x20, 0x22, 0x24 and 0x26. The BUF_LEN fields of an inline descriptor are ignored.
   * - 0x28
     - 2
     - FRAME_LEN
     - Frame length in bytes from the destination address to the end of the payload, FCS excluded, 60 to 1,996.
   * - 0x2A
     - 1
     - NUM_BUFFERS
     - 1 to 4 gather buffers, or 0 for an inline frame.
   * - 0x2B
     - 1
     - FLAGS
     - [0] LAUNCH (LAUNCH_TIME is valid), [1] MACSEC (protect with the SC's SA), [2] INLINE.
   * - 0x2C
     - 1
     - SC
     - Transmit SC, 0 to 7.
   * - 0x2E
     - 2
     - COOKIE
     - Returned unchanged in the completion record.
   * - 0x30
     - 8
     - LAUNCH_SEC
     - Launch time, seconds, below 2^33.
   * - 0x38
     - 4
     - LAUNCH_NS
     - Launch time, nanoseconds, below 10^9.
   * - 0x3C
     - 4
     - LAUNCH_FRAC
     - Launch time, fraction in 2^-32 ns.

An inline frame (NUM_BUFFERS 0 and FLAGS.INLINE) of at most 192 bytes is carried in the ring itself, in the ceil(FRAME_LEN / 64) entries that follow its descriptor, starting at byte 0 of the first of them. These entries belong to the frame and HEAD moves past them with it.

A descriptor with INLINE set and NUM_BUFFERS 0 always occupies 1 + ceil(min(FRAME_LEN, 192) / 64) entries, also when it is malformed. A descriptor with INLINE set, 1 to 4 buffers and a FRAME_LEN of at most 192 is a gather descriptor. With INLINE set, a FRAME_LEN above 192 is always malformed. A descriptor is malformed, and completes with status DESC_ERROR without sending anything, when NUM_BUFFERS is above 4, NUM_BUFFERS is 0 without INLINE, an inline FRAME_LEN is above 192, the buffer lengths do not add up to FRAME_LEN, FRAME_LEN is outside 60 to 1,996, SC is above 7, or LAUNCH is set with LAUNCH_SEC of 2^33 or more or LAUNCH_NS of 10^9 or more. A frame whose buffer read returns an error response completes with status BUS_ERROR. A descriptor entry whose own read returns an error completes as a one-entry BUS_ERROR record. COOKIE, SC and AN of such a record are meaningless. Error records are completed in ring order with the other frames of their ring, with no PN and a zero timestamp.

Transmit reads and line rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transmit DMA reads descriptors and gather buffers with IDs 0x00 to 0x0F, at most 16 reads at a time, and frees an ID with the last beat of its read. Descriptors are prefetched in blocks of up to four ring entries, one read of up to 256 bytes. A block never crosses a 4 KB boundary or the end of the ring. A ring that still holds more than one unconsumed block is fetched only in whole blocks of four entries (see below for a ring whose next frame waits for entries), so a ring that software keeps full costs a quarter of a read per entry. Each gather buffer is read in bursts of 16 beats counted from the beat that holds its first byte, and a burst is cut short only at the end of the buffer or at a 4 KB boundary. A buffer of B bytes that starts at byte offset o within a 16-byte beat and crosses no 4 KB boundary therefore takes ceil(ceil((o mod 16 + B) / 16) / 16) reads. A ring counts as gathered while its last admitted frame needs data reads, and from reset or soft reset until it admits its first frame. Descriptor reads issued for gathered rings hold at most 8 IDs in all. A gathered ring whose blocks are all still in flight asks for no further block until one of them returns, unless a data read was offered in the previous cycle, whether or not it was issued in that cycle. The exception is needed because the parser turns returned entries into frames ahead of their data reads, so a ring that software keeps full can have no returned block left while its frames still wait for IDs, and holding it until its next block returns would leave it dry for a round trip. Data reads take a free ID before a prefetch for a ring that holds four or more blocks (counting blocks in flight). While a data read is offered and cannot be issued, such a prefetch is issued only when more than four IDs were free at the start of the previous cycle. A grant or a return in that cycle is not counted, so such a prefetch can leave four IDs free. A prefetch for a ring that holds at most three blocks alternates with data reads when both wait, so that data reads, however busy, never hold back a ring close to running dry for more than every other free ID. Three blocks are needed because a ring of 64-byte inline frames empties three blocks in about 0.2 us, far less than a round trip.

Reads are issued no faster than the R channel can return their beats, one beat a cycle. The DMA keeps a credit of beats that starts at 64 after reset and soft reset, grows by one every cycle up to 64, and is charged with the beats of every read (ARLEN + 1) in the cycle in which the read is chosen. A read is chosen only while the credit is zero or more. Reads issued faster would wait in the memory for the R channel while they hold their IDs, which costs IDs without bringing their data sooner.

The prefetch store holds 32 blocks, and a ring holds at most 32 of them. A ring that holds a block gets a further one only while more blocks are free than there are rings that hold none, disabled rings included. A ring whose class has no free record gets a further block only while it holds fewer than 8, so that a class whose frames wait for the scheduler leaves the store to the rings that can send. Among the rings that may fetch, a ring that holds no block is served first, then a ring that holds exactly one block, and then the other rings, in each group the highest class first. Blocks in flight count as held. The middle group is needed because the read port holds back a prefetch for a ring with four or more blocks while a data read waits. Served by class alone, such a prefetch of a higher ring would stand in front of a ring whose last block is being parsed, and that ring would run dry while a lower ring whose class lacks only a free record keeps taking blocks.

The parser offers a frame for admission only when every entry of the frame has returned, which is its descriptor and, for an inline frame, the ceil(min(FRAME_LEN, 192) / 64) entries that follow it. Otherwise the frame is not offered, HEAD does not move, and the parser passes over the ring until those entries have returned. The parser therefore never waits in the middle of a frame, and a block in flight on one ring never holds up the others. While none of its blocks is in flight, its class has a free record and no frame of it was refused, a ring whose next frame waits in this way counts as a ring that holds no block in every rule of this section, also in the count of rings that hold none. It is therefore served in the first group and fetched in part blocks. A ring is still fetched only while its ENABLE is 1, so a frame whose descriptor was fetched before ENABLE was cleared, and some of whose entries were not, waits with HEAD on its descriptor until ENABLE is set again or a TX soft reset. An entry whose read returned an error counts as returned, and an inline frame with such an entry completes with status BUS_ERROR and takes all its entries. A ring of SIZE below 2 + ceil(min(FRAME_LEN, 192) / 64) can never hold all the entries of an inline frame, so such a frame waits until a TX soft reset.

A gathered frame is written to the page store only when every one of its reads has returned. An inline frame or an error record needs no read and may reach the page store ahead of a gathered frame of another class that waits for its data. Frames of one class always reach the page store in ring order.

Because an ID is held for a whole memory round trip whatever the length of its read, the sustained rate of a stream is set by the reads in flight that it needs:

N = R x T_hold / T_wire

where R is the mean number of reads per frame (data reads plus the frame's share of its descriptor block), T_hold is the mean time from a read's address handshake to its last beat, and T_wire is the mean wire time of a frame at 25 Gb/s, 0.32 ns per wire byte of "Wire length" (gap included). T_hold is the memory latency plus about 70 ns for the beats of a 16-beat read, which the memory can interleave with other reads. Transmit sustains 25 Gb/s on a stream whose N is at most 16 over the stream. Stretches of a random stream above the mean are covered by the frames already queued in the page store. A 1,996-byte gathered frame is ready for release about 1.4 us after its admission at a latency near 1 us (its reads, paced to the read data channel, and its drain into the page store), so the frames queued ahead of it must last that long on the wire. On two rings the frames of the other class fill the gap. On one ring they must come from the frame's own class, which holds up to 64 frames and 64 pages when it is unscheduled (see "Page store"), or 56 frames of 64 bytes ahead of the long frame. A class whose ring has CTRL.LAUNCH, CTRL.QBV or CTRL.CBS set keeps at most 40 pages, about 1.1 us of 64-byte frames, so a stream on one such ring can lose a start position before a long gathered frame at a latency near 1 us. A stream whose N is above 16 runs at 25 Gb/s x 16 / N at most.

The table gives the arithmetic of the streams that the tests measure. It counts MACsec frames without an SCI (48 bytes of wire overhead), the shorter wire time and so the harder case, and descriptor blocks of four entries where the stream keeps its rings full.

.. list-table:: Read arithmetic of the transmit streams
   :header-rows: 1
   :widths: 34 10 10 12 10 8 16

   * - Stream
     - R
     - Wire bytes
     - Latency
     - T_hold
     - N
     - Line rate
   * - 64-byte inline frames, two per 256-byte read
     - 0.5
     - 112
     - 200 ns to 1 us
     - 0.67 us
     - 9.3
     - yes
   * - The same at a fixed latency
     - 0.5
     - 112
     - 1 us
     - 1.07 us
     - 14.9
     - yes
   * - Random FRAME_LEN 64 to 1,996 in 1 to 4 buffers at any alignment, one buffer in five across a 4 KB boundary (5.88 data reads)
     - 6.13
     - 1,077
     - 200 ns to 1 us
     - 0.67 us
     - 11.9
     - yes
   * - The same at a fixed latency
     - 6.13
     - 1,077
     - 1 us
     - 1.07 us
     - 19.0
     - no, 21.0 Gb/s at most
   * - Random FRAME_LEN 60 to 1,996 (one in ten 60 and one in ten 1,996 bytes) in pieces of at most 700 bytes, a third of the frames up to 192 bytes gathered and the rest inline (5.45 data reads)
     - 5.73
     - 1,092
     - 200 ns to 1 us
     - 0.67 us
     - 11.0
     - yes
   * - 70 % 64-byte inline frames, 30 % random gathered frames as above with one read per descriptor
     - 2.41
     - 401
     - 200 ns to 1 us
     - 0.67 us
     - 12.6
     - yes
   * - 85 % 64-byte inline frames, 15 % random gathered frames as above with one read per descriptor
     - 1.46
     - 257
     - 200 ns to 1 us
     - 0.67 us
     - 11.9
     - yes
   * - Periods of 15 inline frames of FRAME_LEN 64 and one of FRAME_LEN 1,996 in three buffers aligned to 256 bytes (9 data reads)
     - 1.05
     - 233
     - 200 ns to 1 us
     - 0.67 us
     - 9.4
     - yes
   * - The same at a fixed latency
     - 1.05
     - 233
     - 1 us
     - 1.07 us
     - 15.0
     - yes
   * - Random FRAME_LEN 64 to 1,996 in one buffer aligned to 256 bytes
     - 4.77
     - 1,077
     - 1 us
     - 1.07 us
     - 14.8
     - yes
   * - FRAME_LEN 256k (k = 1 to 7) in one buffer aligned to 256 bytes
     - k + 0.25
     - 256k + 48
     - 1 us
     - 1.07 us
     - 13.7 at most
     - yes
   * - FRAME_LEN 257 in one buffer aligned to 256 bytes
     - 2.25
     - 305
     - 1 us
     - 1.07 us
     - 24.7
     - no, 16.2 Gb/s at most

The figures are computed from the layout of each stream, not measured, except the line rate of the mixed and periodic rows. These streams are measured on rings 0 and 1 and on ring 0 alone, each ring unscheduled and kept full (24 to 40 frames between HEAD and TAIL, TAIL moved once per 16 frames), one SC without an SCI (GCM-AES-128, confidentiality on, offset 0) and gathered frames cut into the fewest buffers of at most 700 bytes of equal length, none across a 4 KB boundary. ``make test TEST=tx_mix_85 SEED=n`` runs 768 frames of the 85 % stream, and ``tx_mix_70``, ``tx_mix_periodic`` and ``tx_mix_periodic_1us`` run the other rows in the same way. ``tx_mix_85_long`` and ``tx_mix_periodic_long`` run 2,048 frames of the 85 % and periodic streams at 200 ns to 1 us. The ``tx_one_ring_*`` tests run 800 frames of each stream on ring 0 alone. Each test fails on any start position lost from 3,200 cycles after the first TAIL write:

.. list-table:: Rate over the window from 3,200 cycles after the first TAIL write
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Seeds
     - Positions lost
     - Rate over the window
   * - ``tx_mix_70``
     - 180 to 189
     - 0
     - 24.97 to 24.98 Gb/s
   * - ``tx_mix_85``
     - 180 to 189
     - 0
     - 24.98 to 24.99 Gb/s
   * - ``tx_mix_periodic``
     - 180 to 189
     - 0
     - 25.00 Gb/s
   * - ``tx_mix_periodic_1us``
     - 180 to 189
     - 0
     - 25.00 Gb/s
   * - ``tx_mix_85_long``
     - 180 to 185
     - 0
     - 24.98 Gb/s
   * - ``tx_mix_periodic_long``
     - 180 to 185
     - 0
     - 25.00 Gb/s
   * - ``tx_one_ring_70``
     - 190 to 197
     - 0
     - 24.98 Gb/s
   * - ``tx_one_ring_85``
     - 190 to 197
     - 0
     - 24.98 Gb/s
   * - ``tx_one_ring_periodic``
     - 190 to 197
     - 0
     - 25.00 Gb/s
   * - ``tx_one_ring_periodic_1us``
     - 190 to 197
     - 1 at seeds 191, 194, 195 and 196 (572 to 932 bytes, 3,779 to 4,248 cycles after the first TAIL write), 0 at the others
     - 24.85 to 25.00 Gb/s

The rate over the window counts each frame's wire bytes without the rounding of its start to lane 0 or 4, so a stream at line rate shows slightly less than 25 Gb/s.

A 64-byte frame in a gather buffer needs 1.25 reads for 112 wire bytes (N = 23.4 at 200 ns to 1 us), so send short frames inline.

A stream that starts after an idle period first has to fill the read path and the page store. Its start-up interval runs from the TAIL write that makes a ring non-empty to the first frame after which line rate holds. The round trips at the longest latency of 1 us (T_hold = 1.07 us) give a lower bound on the interval:

.. list-table:: Lower bound on the start-up interval at 1 us
   :header-rows: 1
   :widths: 70 15 15

   * - Step
     - Time
     - Cycles
   * - Descriptor round trip of the first block of each ring
     - 1.07 us
     - 418
   * - Data round trip of the first frames, whose reads find at least 8 free IDs
     - 1.07 us
     - 418
   * - Fill of the page store, one more data round trip
     - 1.07 us
     - 418
   * - Drain of a frame of FRAME_LEN 1,996 into the page store at 16 bytes a cycle
     - 0.32 us
     - 125
   * - Release to /S/
     - 0.08 us
     - 32
   * - Lower bound
     - 3.61 us
     - 1,411

The frames of the first data round trip leave while the reads of the second are in flight, and only after the second round trip does the page store hold the frames of a whole round trip of reads, which cover a stretch of the stream above its mean. The bound is 3.4 round trips at 1 us, and it is shorter at a shorter latency.

For every stream of the read table, allow a start-up interval of 3,200 cycles (8.2 us) from the TAIL write. On a stream whose N is at most 16, every frame whose /S/ lies at or after the end of that interval starts at the first start position that the previous frame leaves free. The 1,411 cycles above are a computed lower bound, not a promise. A stream of inline frames needs a step that the bound lacks. Its rings count as gathered until they admit a frame, so its first descriptor reads hold at most 8 IDs, and its reads in flight reach the N of the table only over several round trips. A stream that starts on rings whose last frames were inline can find the read IDs taken by descriptor prefetches. Streams of gathered frames also lose start positions after 1,411 cycles, both at a fixed latency of 1 us (N of 13.7 to 14.8) and at 200 ns to 1 us. The 3,200 cycles cover the longest loss measured, 3,169 cycles, and are not computed like the bound.

Page store
~~~~~~~~~~

The transmit page store holds 32 KB as 128 pages of 256 bytes. Every class owns 8 pages (2 KB), which hold one frame of the longest FRAME_LEN, and the other 64 pages form a pool that the classes share. Pages hold frame bytes only. The record of each frame is kept in its class queue, which has 64 records per class.

The transmit DMA admits a frame into its class before it issues the frame's reads. Admission takes one record and P pages, where P is ceil(FRAME_LEN / 256) for a well-formed descriptor and 0 for a malformed one, whose error record holds no bytes. The store has one admission port (``rsv_valid``, ``rsv_class``, ``rsv_pages`` and ``rsv_ready`` of ``ul_page_if``), so two classes never ask in the same cycle, and it answers in the cycle of the request. A refused request is withdrawn.

The request also carries ``rsv_timed``, which is 1 for a frame whose descriptor has FLAGS.LAUNCH on a ring with CTRL.LAUNCH set and whose descriptor was read without error. FRAME_LEN is at most 1,996, so P is at most 8.

Let U_c be the pages that class c holds, Q_c = max(0, U_c - 8) the pool pages among them, and F = 64 - (Q_0 + ... + Q_7) the pool pages that are free. A frame of P pages needs G = max(0, U_c + P - 8) - Q_c pool pages. It is admitted when its class has a free record and

- G = 0, or
- G <= F and Q_c + G <= S_c,

with the share S_c chosen as follows:

.. list-table:: Pool share of a request
   :header-rows: 1
   :widths: 50 50

   * - Class and request
     - S_c
   * - Class held (see "Held classes")
     - 8
   * - Class not held, ``rsv_timed`` 1
     - max(8, floor((F - G) / 2))
   * - Class not held, ``rsv_timed`` 0, ring with CTRL.LAUNCH, CTRL.QBV or CTRL.CBS set
     - 32
   * - Class not held, ``rsv_timed`` 0, ring with CTRL.LAUNCH, CTRL.QBV and CTRL.CBS clear (an unscheduled class)
     - max(32, Q_c + F - 8)

The rows are taken in order, so a held class gets 8 whatever its CTRL bits. A held class can therefore grow to its own 8 pages and 8 pool pages, and a class that is neither held nor unscheduled to its own 8 and 32 pool pages. A timed frame takes pool pages up to 8, and beyond that only while its class holds no more pool pages after the grant than half of those that stay free after it.

An unscheduled class, whose frames wait for nothing but the wire and the higher classes, can take pool pages beyond 32 as long as 8 pool pages stay free after the grant. A stream on one unscheduled ring therefore grows to its own 8 and 56 pool pages. That is 56 frames of 64 bytes queued ahead of a 1,996-byte frame, which "Transmit reads and line rate" needs for a stream on one ring. The 8 pool pages that it leaves are there for a class that starts next to it.

The store takes the CTRL.LAUNCH, CTRL.QBV and CTRL.CBS bits of each class ring from the copy that the scheduler uses. Its own copy holds the reset values of the bits (all clear) after a reset, and a TX soft reset does not change it. Let w be the cycle in which a CTRL write completes. Requests up to cycle w + 2 are judged on the old bits and requests from cycle w + 3 on the new ones. A class whose bits change so that it becomes or stops being unscheduled shows a ``room_pages`` of 0 in cycle w + 3. Pages are never taken back, so a class that holds more than 32 pool pages when its ring gets CTRL.LAUNCH, CTRL.QBV or CTRL.CBS keeps them until its frames leave (see the limits below). Set these bits on a ring whose frames have drained.

Launch-time classes whose frames wait far ahead leave most of the pool to a class that streams. The table gives the pages of a streaming class whose ring is not unscheduled, for example a gated class whose gate is open. An unscheduled streaming class takes up to 8 pool pages fewer than the free pool instead of 32. With frames of the same size as the launch-time class, it then holds 48 pages (8-page frames) or 43 pages (1-page frames) next to one launch-time class, and the other rows are unchanged. A launch-time class that starts after an unscheduled class has filled gets 8 pool pages:

.. list-table:: Pool pages of launch-time classes that wait far ahead
   :header-rows: 1
   :widths: 34 22 22 22

   * - Classes that fill
     - Their pool pages, 8-page frames
     - Their pool pages, 1-page frames
     - Pages of a streaming class, 8-page and 1-page frames
   * - One launch-time class
     - 16
     - 21
     - 40 and 40
   * - Two launch-time classes, one after the other
     - 16 and 16
     - 21 and 14
     - 40 and 37
   * - A class that holds 32 pool pages, then one launch-time class
     - 8
     - 10
     - 32 and 30

A lone train of 1,996-byte launch-time frames thus keeps three frames (24 pages) in the store, which the limits below rate at about 23.9 Gb/s at a fixed 1 us read latency.

A class whose earlier frames have all left holds no page, so a frame of up to 8 pages is admitted whatever the pool holds, provided a record is free. A class keeps every page of an admitted frame until the frame has been read out, and no share rule takes pages back.

Held classes
^^^^^^^^^^^^

The scheduler reports the held classes on ``held`` of ``ul_head_if``, one bit per class, from a register. Class c is held in cycle t + 1 when in cycle t

- a shaper serves it (CTRL.CBS set and the class named in CBS_CLASS, see "Credit-based shapers"), or
- it has CTRL.QBV set and the gate-list engine reports its gate closed in cycle t, which is the gate at the lead time of cycle t - 7 (see "Gate timing at the scheduler"), or
- its wait outcome in cycle t + 1 is 1.

The first two terms hold whether or not the class has a frame, so a shaped class, and a gated class while its gate is closed, is held before its first frame is admitted. Every gate reads closed while ``settling`` is high, and the admin gates apply while no list runs. The scheduler sees a CTRL or CBS_CLASS write of cycle w from cycle w + 2, so the bit follows it from cycle w + 3.

The wait outcome of class c records the last wait of its head. It is 1 when the head waited for its own shaper credit or its own gate, and 0 when the head waited for anything else. A decision taken in cycle t (the cycle r - 1 of "Release rules") sets the outcome of cycle t + 1 as follows:

.. list-table:: Wait outcome of class c in cycle t + 1
   :header-rows: 1
   :widths: 65 35

   * - Scheduler in cycle t
     - Outcome in cycle t + 1
   * - Takes no decision (TX_ENABLE 0, TX stop or clear, a full completion queue, a held clock adjustment)
     - Unchanged
   * - Has no valid word in its slot (10 Gb/s)
     - Unchanged
   * - Judges no head of c (empty queue, a head whose command is in flight, a class with CTRL.QBV while ``settling``)
     - Unchanged
   * - Releases the head of c
     - Unchanged
   * - Judges a head of c that completes or would complete with an error (an error status from the DMA, NO_SA, TOO_LONG, LATE or GATE)
     - Unchanged
   * - Judges a head of c with a launch time (CTRL.LAUNCH and FLAGS.LAUNCH) that waits for its position
     - 0
   * - Judges a head of c without a launch time that its shaper refuses for lack of credit
     - 1
   * - Judges a head of c without a launch time, of a class with CTRL.QBV, whose gate fits it at neither lane position of the slot, whether or not the lanes are free
     - 1
   * - Judges a head of c without a launch time that waits only for the wire, for a higher class or at the launch barrier
     - 0

A hard reset and a TX soft reset clear every outcome and every held bit. Because a release and the cycles without a verdict keep the outcome, a class whose head waited for its credit or gate stays held between two of its frames. Because outcomes of Qbv classes in the first 393 cycles after a step or set while a list runs are not exact, the bit of such a class is not exact there either, and a model must accept either share for it in that interval.

The store registers ``held`` once more and judges requests of cycle t + 2 on that copy. A request in cycle t + 1 is judged on the earlier value.

Limits of the pool
^^^^^^^^^^^^^^^^^^

A stream of 1,996-byte frames needs 32 pages (four frames) in the store to hold 25 Gb/s at a read latency of 1 us, because each frame keeps its pages for about 2.05 us from admission to the end of its read-out. At 10 Gb/s 16 pages are enough. Classes that were held before they filled leave the others this much:

.. list-table:: Pages of a streaming class next to k classes held before they filled, with 8-page frames
   :header-rows: 1
   :widths: 16 22 22 40

   * - k
     - Pool pages of the held classes
     - Pool pages free
     - Pages of the streaming class, rate at 25 Gb/s and 1 us
   * - 1 to 4
     - 8 to 32
     - 56 to 32
     - 40, line rate
   * - 5
     - 40
     - 24
     - 32, line rate
   * - 6
     - 48
     - 16
     - 24, about 23.9 Gb/s
   * - 7
     - 56
     - 8
     - 16, about 16.0 Gb/s (line rate at 10 Gb/s)

An unscheduled streaming class holds 56 pages for k = 1 and 48 for k = 2, and the pages of the table for k of 3 or more.

These cases fall outside that table:

- A shaped class is always held, so it keeps at most 16 pages. With 1,996-byte frames at a 1 us read latency this sustains about 16 Gb/s, and a shaper set to a higher rate cannot be reached with such frames.
- A train of 1,996-byte launch-time frames keeps at most 24 pages (three frames). Each frame keeps its pages for about 2.05 us at a 1 us read latency, so the store allows one such launch about every 0.68 us, and launch times spaced closer, down to the wire time of 0.654 us, can complete as LATE.
- Pages that a class took while it was not held stay with it when it becomes held. A gated class whose gate is open and that waits only for the wire or a higher class is not held, so it can carry up to 32 pool pages into its closed interval. Two such classes can hold the whole pool for that interval, and a streaming class then has its own 8 pages (about 8.0 Gb/s at 25 Gb/s and 1 us, 5.4 Gb/s at 10 Gb/s).
- Classes that wait only for a higher class are not held. Two lower classes with full rings can hold the whole pool when a higher class starts, which then starts on its own 8 pages and gains pool pages only as the lower classes send in the idle wire time between its frames. The start-up interval of "Transmit reads and line rate" assumes that the stream can take 32 pages, and it does not hold in this case.
- Two open classes can take the whole pool between them (32 pool pages each), and a third class then has its own 8 pages until their frames leave. Classes that are not held send, so their pages return at line rate.
- An unscheduled class that streams alone holds up to 56 pool pages. A class that starts next to it has its own 8 pages and 8 pool pages, and gains more only as the first class sends. If the new class is higher and keeps the wire busy, that happens only in the idle wire time between its frames, as in the case of two lower classes above, and the start-up interval of "Transmit reads and line rate" does not hold for it either.
- An unscheduled class that holds more than 32 pool pages keeps them when its ring gets CTRL.QBV or CTRL.CBS. With its gate closed or its shaper holding it, another class then streams on its own 8 pages and 8 pool pages (about 16 Gb/s with 1,996-byte frames at 25 Gb/s and 1 us) until the class sends again.

The counts change as follows, with t the cycle of the event:

.. list-table:: Page and record counts
   :header-rows: 1
   :widths: 50 50

   * - Event in cycle t
     - Counted from
   * - Grant of P pages and one record (``rsv_valid`` and ``rsv_ready``)
     - Cycle t + 1. Grants can come in consecutive cycles.
   * - Enqueue of a frame that wrote fewer pages than it was granted (``fr_valid`` and ``fr_ready``)
     - The unused pages are free from cycle t + 2.
   * - Discard command from the scheduler
     - Every page of the frame is free from cycle t + 2, and its record from cycle t + 1.
   * - Release command from the scheduler
     - The record is free from cycle t + 1.
   * - Read of the last line of a page, or of the frame's last line
     - The page is free from the cycle in which that line is valid on the read port (``ul_txrd_if``), two cycles after the read.

Every request is judged on the counts at the start of its cycle. A grant in cycle t and pages of the same class that count as free from cycle t + 1 are applied together, so the class holds U_c - returned + P pages from cycle t + 1, and its pool pages and F follow from that count.

The store publishes the room of each class (``room_pages``, at most 15), the largest P that the rule would admit for a request of that class with the ``rsv_timed`` value of its last request. It is computed from the counts, the held copy, the copy of the CTRL bits and the timed value of one cycle and shown in the next. Every class shows 0 during a reset or TX soft reset and in the first cycle after it, and the timed value of every class is 0 from then until its first request. In the cycle after any grant every class shows 0. A class also shows 0 in the cycle in which the store's copy of its held bit takes a new value, and in the cycle after a refused request of the class whose ``rsv_timed`` differs from that of its previous request. The value is therefore never above the room in the cycle in which it is read, but it can be below it. The DMA reads it only to decide when to offer a refused ring again, and ``rsv_ready`` alone decides admission. ``room_pages`` does not depend on the records of the class, and ``room_record`` shows whether a class had a free record in the previous cycle.

Transmit completion record
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Transmit completion record, 32 bytes
   :header-rows: 1
   :widths: 10 8 16 66

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0x00
     - 1
     - STATUS
     - 0 OK, 1 LATE, 2 GATE, 3 TOO_LONG, 4 NO_SA, 5 BUS_ERROR, 6 DESC_ERROR, 7 ABORTED (a preemptable frame abandoned after its first segment, see "Mode changes and resets").
   * - 0x01
     - 1
     - RING
     - Class of the ring.
   * - 0x02
     - 1
     - SC
     - SC from the descriptor.
   * - 0x03
     - 1
     - AN
     - AN the frame was sent with. AN is meaningless for a frame sent without MACsec and for a frame that was not sent.
   * - 0x04
     - 2
     - DESC_INDEX
     - Ring index of the descriptor.
   * - 0x06
     - 2
     - COOKIE
     - From the descriptor.
   * - 0x08
     - 8
     - PN
     - PN the frame was sent with. Zero when no PN was allocated.
   * - 0x10
     - 8
     - TS_SEC
     - SFD time, seconds.
   * - 0x18
     - 4
     - TS_NS
     - SFD time, nanoseconds.
   * - 0x1C
     - 4
     - TS_FRAC
     - SFD time, fraction. The timestamp is zero for a frame that was not sent.

Records are written in the order in which they enter the completion queue. This is the order in which the scheduler released or rejected the frames, except for a preemptable frame, whose record enters when its final segment ends or when it is abandoned (see "Timestamps and completion order"). Within one ring this is ring order.

Receive buffer descriptor
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Receive buffer descriptor, 16 bytes
   :header-rows: 1
   :widths: 10 8 16 66

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0x00
     - 8
     - BUF_ADDR
     - Buffer address, 64-byte aligned.
   * - 0x08
     - 4
     - BUF_LEN
     - Buffer length in bytes, a multiple of 64, at least 2,048. At most the first 64 KB of a buffer are used.

Frames are packed into the current buffer of their ring. Each frame starts at a 64-byte aligned offset, directly after the previous frame of that ring rounded up to 64 bytes. A frame that does not fit into the rest of the buffer goes to the start of the next buffer, and the rest of the old buffer stays unused. A buffer is given back to software when its last frame's completion has been written. A frame longer than a whole buffer is discarded and counted in DROPS, and the buffer is kept. A write response error marks every frame with bytes in that burst with FLAGS.BUS_ERROR. A buffer descriptor whose read beat returns an error response is skipped. BUF_HEAD passes it, its buffer is not used, and IRQ_RX_CAUSE[1] is set.

Receive completion record
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Receive completion record, 32 bytes
   :header-rows: 1
   :widths: 10 8 16 66

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0x00
     - 2
     - BUF_INDEX
     - Buffer descriptor index the frame was written into.
   * - 0x02
     - 2
     - BUF_OFFSET
     - Byte offset of the frame in that buffer.
   * - 0x04
     - 2
     - LENGTH
     - Frame length in bytes after the SecTAG and ICV were removed, FCS excluded.
   * - 0x06
     - 1
     - VERDICT
     - 0 OK, 1 UNCHECKED, 2 DELAYED, 4 INVALID, 6 NO_SA (unknown SCI), 7 UNUSED_SA (SA not in use), 9 UNTAGGED.
   * - 0x07
     - 1
     - FLAGS
     - [0] PTP, [1] VLAN, [2] MACSEC, [3] DECRYPTED, [4] BUS_ERROR.
   * - 0x08
     - 1
     - SC
     - Receive SC that matched. 0 for UNTAGGED and NO_SA.
   * - 0x09
     - 1
     - AN
     - AN from the SecTAG. 0 for UNTAGGED and NO_SA.
   * - 0x0A
     - 1
     - RING
     - Ring the frame was steered to.
   * - 0x0B
     - 1
     - CAUSE
     - Counter that the frame incremented, given as its verdict code.
   * - 0x0C
     - 4
     - PN
     - PN field of the SecTAG. 0 for UNTAGGED and NO_SA.
   * - 0x10
     - 8
     - TS_SEC
     - SFD timestamp, seconds.
   * - 0x18
     - 4
     - TS_NS
     - SFD timestamp, nanoseconds.
   * - 0x1C
     - 4
     - TS_FRAC
     - SFD timestamp, fraction.

Only delivered frames get a completion record. A completion record is written only after every data write of its frame has its write response, and the records of one ring are in frame order. A write response error on a burst of records sets IRQ_RX_CAUSE[1]. Its records are not written again, and CPL_TAIL moves past them.

Time and timing
---------------

Time formats
~~~~~~~~~~~~

PTP time is {seconds (48 bits), nanoseconds (30 bits, below 10^9), fraction (32 bits, in 2^-32 ns)}. Flat time is {nanoseconds (64 bits), fraction (32 bits)} and equals seconds x 10^9 + nanoseconds, with the same fraction. The clock keeps both in lockstep. Every cycle it adds the increment {ns (8 bits), fraction (32 bits)}, nominally 2.56 ns (0x02_8F5C28F6).

Launch times and gate-list base times are accepted only with seconds below 2^33 (about 272 years). A descriptor beyond that completes as DESC_ERROR and a gate-list commit beyond it sets GCL_STATUS.ERROR. Within this range the flat time never wraps, so every compare is a plain unsigned compare.

Time now and time ahead
~~~~~~~~~~~~~~~~~~~~~~~

Cycles are counted from the hard reset. Cycle 0 is the first cycle in which ``rst_n`` is high. Time now is zero in cycles 0, 1 and 2, and in cycle c from then on it is (c - 2) times the nominal increment until the first adjustment, in both formats. Time ahead is A times the nominal increment in cycles 0, 1 and 2 and (c - 2 + A) times it from then on.


The clock keeps two copies. Time now is what software reads and what every timestamp uses. Time ahead runs exactly A = TX_LATENCY + SCHED_DEPTH cycles ahead of time now, so the value of time ahead in cycle t equals the value of time now in cycle t + A. The scheduler uses time ahead, and the gate-list cycle timer a lead time taken from it (see "Gate list").

An adjustment is a write of INCR_NS, ADJ_PPB, STEP_NS or SLEW_NS, or of PHC_CTRL.SET. Let w be the cycle in which its register write completes its last address or data handshake. A rate change (an INCR_NS or ADJ_PPB write) is never held. It reaches time ahead in cycle w + 10 and time now in cycle w + 10 + A, and ``adj_pending`` stays low. The ten cycles cover the register block and the pipelined carries of the clock adders. These are the first cycles whose time includes the new increment, which is therefore the increment of cycle w + 9 of time ahead and of cycle w + 9 + A of time now (see "Byte time and SFD time"). A step, a set or the start of a slew is held until the scheduler allows it. The clock raises ``adj_pending`` in cycle w + 5. If h is the first cycle at or after w + 5 in which ``adj_clear`` and ``adj_pending`` are both high, time ahead shows the adjustment from cycle h + 4 and time now from cycle h + 4 + A. ``adj_pending`` is high from cycle w + 5 to cycle h + 3 and low from h + 4. The scheduler raises ``adj_clear`` in cycle w + 6 at the earliest (see below), so a held adjustment reaches time ahead in cycle w + 10 at the earliest, the cycle in which a rate change written in the same cycle would.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Adjustment
     - ``adj_pending``
     - Time ahead, ``ahead_changed``
     - Time now, ``now_changed``
   * - INCR_NS, ADJ_PPB
     - stays low
     - w + 10, ``ahead_changed`` in w + 9
     - w + 10 + A, ``now_changed`` in w + 9 + A
   * - STEP_NS, PHC_CTRL.SET, SLEW_NS
     - w + 5 to h + 3
     - h + 4
     - h + 4 + A

``ahead_changed`` pulses in the cycle in which time ahead first shows the adjustment, and ``now_changed`` in the cycle in which time now first shows it. For a rate change both pulse in the first cycle of the new increment, one cycle before the time includes it, and ``ahead_incr`` and ``now_incr`` change with them. ``ahead_stepped`` pulses with ``ahead_changed`` for a step or a set only. Time now reads the SET value in cycle h + 4 + A, so time ahead is loaded with it in cycle h + 4. A new increment is used for the first time in the cycle of each copy's pulse, so a frame that is already released is timed and timestamped against one consistent clock. The write response of every adjustment is held until the adjustment has reached time now, and the register block accepts no other access meanwhile, so at most one adjustment is in flight.

A rate written through ADJ_PPB gives the increment nominal + round-half-up(nominal x ppb / 10^9) in 2^-32 ns. A slew of M = abs(SLEW_NS) nanoseconds runs for N = max(SLEW_CYCLES, M) cycles. In its k-th cycle (k = 1 to N) one nanosecond is added, or removed for a negative slew, when floor(k x M / N) is greater than floor((k - 1) x M / N). A slew therefore never moves the clock by more than one nanosecond in a cycle, and the clock stays monotonic. A new slew replaces one that is still running from its own cycle s (see below), so the replaced slew adds or removes nothing in cycle s. A step, a set or a rate change leaves a running slew as it is.

If a slew reaches time ahead in cycle s (``ahead_changed`` pulses), its k-th cycle is cycle s + k of time ahead. For a forward slew ``ahead_slewing`` is high in cycles s to s + N, so it is high in every cycle in which time ahead can gain a nanosecond over the increment, and in the cycle before the first of them. A backward slew leaves it low. ``ahead_slew_left`` gives the nanoseconds that the forward slew will still add to time ahead after the current cycle. In cycle s + j (j = 0 to N) it is min(M - floor(j x M / N), 65,535), so it is M in cycle s and 0 in cycle s + N. It is 0 in every cycle in which no forward slew runs, and from cycle s on when a backward slew replaces a forward one. It is 0 whenever ``ahead_slewing`` is low.

.. list-table:: Clock signals to the scheduler
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``adj_pending``
     - out
     - 1
     - A step, set or slew waits for ``adj_clear``.
   * - ``adj_clear``
     - in
     - 1
     - The scheduler allows the waiting adjustment. The clock ignores it while ``adj_pending`` is low.
   * - ``ahead_changed``
     - out
     - 1
     - Pulse in the first cycle in which time ahead shows an adjustment of any kind.
   * - ``ahead_stepped``
     - out
     - 1
     - Pulse with ``ahead_changed`` for a step or a set.
   * - ``ahead_slewing``
     - out
     - 1
     - A forward slew can add a nanosecond to time ahead in this cycle or the next.
   * - ``ahead_slew_left``
     - out
     - 16
     - Nanoseconds the running forward slew will still add to time ahead after this cycle, saturated at 65,535.

A step, a set or the start of a slew is held until the scheduler has let the wire run empty, so that a frame that is already released is timed against the clock its gate and launch checks used. From the first cycle in which ``adj_pending`` is high (cycle w + 5 of "Time now and time ahead") the scheduler takes no new decision, neither a release nor an error completion. Let c be the first cycle at or after w + 5 in which ``adj_pending`` is high and the last released frame, gap included, ends no later than the /S/ that a lane-4 start would have if released in cycle c + 2. The scheduler raises ``adj_clear`` in cycle c + 1, so h = c + 1, and keeps it high up to cycle h + 4. With no frame on the wire, c = w + 5, ``adj_clear`` rises in cycle w + 6 and the adjustment reaches time ahead in cycle w + 10. If s = h + 4 is the cycle in which ``ahead_changed`` pulses, no decision is taken up to cycle s + 10, and the first decision after the adjustment can be taken in cycle s + 11. By then every time sample in the scheduler's pipeline was taken after the change.

The scheduler keeps the wire occupancy in word positions of its own slots, not in time, and its launch barrier compares each launch time with the time ahead of the current slot. A step or a set, forward or backward and of any size, therefore leaves nothing in the old time base. When the adjustment reaches time ahead the wire has been empty since h, so the first frame after the adjustment is released at the first free slot from cycle s + 11, and the next held adjustment is granted on the idle wire as above.

The grant follows the first cycle of ``adj_pending`` by at most 650 cycles (1.67 us), which is one frame of 2,052 wire bytes at 10 Gb/s (642 cycles) plus the scheduler's own cycles. The wait is counted in word positions, so neither the increment nor a running slew lengthens it. Decisions stop for that time, plus the 4 cycles the clock needs to apply the change, plus 11 cycles. A launch-time frame whose launch position passes while decisions are stopped completes as LATE, and one that a forward step jumps over completes as LATE as before. The grant therefore comes in cycle w + 655 at the latest, and a held adjustment reaches time ahead at the latest in cycle w + 659 and time now in cycle w + 659 + A. The clock asserts the 650-cycle bound.

A rate change (INCR_NS or ADJ_PPB) is not held. Its ``ahead_changed`` pulse comes without ``adj_pending`` in the cycle before, and it never stops a decision. The end bound of every frame already assumes the largest increment (+1000 ppm), and the launch positions follow the increment of each cycle.

Time pins
~~~~~~~~~

The time pins follow time now. Cycle c spans time now from now(c) up to, but not including, now(c + 1), and an event at time t is placed in the cycle c with now(c) <= t < now(c + 1). The pin changes at the clock edge that begins that cycle, when time now is now(c), so an output edge is never late and is early by less than one increment (2.56 ns at the nominal rate, plus a nanosecond during a forward slew). The outputs are driven from flops. The block computes their levels from time ahead, so rate changes, slews and steps are followed in the same cycle as time now shows them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Pin
     - Behaviour
   * - ``capture_in[n]``
     - A rising edge, once synchronized, records time now in CAPn while CAPn_EN is 1.
   * - ``pps_out``
     - High from each second boundary for PPS_WIDTH_NS nanoseconds while PPS_EN is 1.
   * - ``periodic_out[n]``
     - High from START + k x PERIOD for WIDTH nanoseconds (k = 0, 1, 2, ...) while PERn_EN is 1.

The block takes a write to PHC_CTRL or CAP_STATUS in cycle w + 2, where w is the cycle in which the write completes its last address or data handshake. This is one cycle before an adjustment written in cycle w enters the clock. The enables act on the pins from cycle w + 3.

Captures
^^^^^^^^

Each capture input passes through a two-flop synchronizer. The first flop samples ``capture_in[n]`` at every rising edge of ``clk``. When it samples 1 at the edge that begins cycle s, having sampled 0 at the edge that begins cycle s - 1, the capture records time now of cycle s, with the fraction dropped. The synchronizer delay is taken off exactly, because the block keeps time now of the previous cycles for this purpose, also across steps and rate changes. The recorded time is at most one increment after the true edge, plus the sampling uncertainty of one cycle when the edge comes close to the clock edge. The resolution is one cycle.

An edge is captured only when CAPn_EN is 1 in cycle s + 1. The edge detector keeps running while CAPn_EN is 0, so an input that is already high when you set CAPn_EN is not captured. When CAPn_EVENT is 0, the capture loads CAPn_NS, CAPn_SEC_L and CAPn_SEC_H and sets CAPn_EVENT. When CAPn_EVENT is already 1, the held time is kept and CAPn_OVERRUN is set. Either way IRQ_SYS_CAUSE[4 + n] is set. The registers and CAP_STATUS show the capture from cycle s + 2, and the interrupt cause from cycle s + 3.

To read a capture, you read CAPn_NS, CAPn_SEC_L and CAPn_SEC_H while CAPn_EVENT is 1 and then write 1 to CAPn_EVENT in CAP_STATUS. The three values always belong to one edge, because they do not change while CAPn_EVENT is 1. If a capture is decided (cycle s + 1) in cycle w + 2 of a write that clears CAPn_EVENT, the new capture is loaded and CAPn_EVENT stays 1, so no capture is lost without CAPn_OVERRUN. Writing 1 to CAPn_OVERRUN clears it, unless an overrun happens in the same cycle.

Pulse per second
^^^^^^^^^^^^^^^^

``pps_out`` rises in the cycle whose span contains a second boundary of time now (nanoseconds and fraction zero) and falls in the cycle whose span contains that boundary plus PPS_WIDTH_NS nanoseconds. In other words, ``pps_out`` is high in cycle c exactly when the part of now(c + 1) below one second is above zero and at most PPS_WIDTH_NS nanoseconds. This rule holds in every cycle, also across steps and sets. A forward step over a second boundary gives no pulse for that second unless time now lands inside the first PPS_WIDTH_NS nanoseconds of a second, and a backward step into the first PPS_WIDTH_NS nanoseconds of a second repeats the rest of that pulse.

``pps_out`` is low in cycle c unless PPS_EN was 1 in cycle c - 1 as the block sees it. Setting PPS_EN during the high time of a second therefore raises ``pps_out`` for the rest of it. IRQ_SYS_CAUSE[6] is set whenever ``pps_out`` rises.

Periodic outputs
^^^^^^^^^^^^^^^^

Output n has rising edges at r(k) = START + k x PERIOD and falling edges at r(k) + WIDTH, k = 0, 1, 2 and so on, all in nanoseconds of time now, with START = START_SEC x 10^9 + START_NS. Each edge is placed in the cycle whose span contains it. The output is low before START. Because WIDTH and PERIOD - WIDTH are at least 4 ns, and time now advances by at most 3.57 ns in a cycle (at +1000 ppm with a forward slew), a rising and a falling edge never fall into the same cycle, and every pulse and every gap lasts at least one cycle. This needs an increment of at most 2.57 ns, which every increment in the range of INCR_NS and ADJ_PPB meets. The block keeps the time of the next rising and falling edge and adds PERIOD when time now passes it, so rate changes and slews are followed without any error beyond the placement rule.

A step or a set moves the output to the position that belongs to the new time, after a settling time. Let c0 be the first cycle whose time now shows the step, and R the nanoseconds of now(c0) plus 512. From cycle c0 - 1, whose span contains the step, the output keeps the level it had, until the cycle whose span contains R. From that cycle on it follows the rule above as if time now had always run. Therefore:

- An edge that a forward step skips over is not produced. If R lies inside a pulse, the output is high from R, or stays high.
- An edge that a backward step brings back is produced again when time now passes it once more after R.
- Edges between the step and R are not produced, and the level is held over that span.

A new step while the output is settling starts the settling again from the new step. The settling takes 512 ns of time now, which is 144 to 330 cycles.

When you set PERn_EN with a write in cycle w, the output is low and settles in the same way, with R the nanoseconds of time ahead in cycle w + 2, plus 512. That time ahead equals time now of cycle w + 2 + A. Set START at least 1 us after time now when you enable the output. The settling then ends before START, the output is low until START, and its first rising edge is placed exactly at START. Clearing PERn_EN drives the output low from cycle w + 3. A step or set while an output is disabled has no effect on it.

The periodic outputs assume time now below 2^33 seconds. The range checks on the registers keep START below that.

Byte time and SFD time
~~~~~~~~~~~~~~~~~~~~~~

The byte time follows the increment of the cycle concerned. The increment of cycle c is the one that the clock adds from now(c) to now(c + 1), as ``now_incr`` shows it in cycle c (``ahead_incr`` for time ahead), so a lane is placed within the span of its own word's cycle, also in the cycle before a rate change reaches the time. A slew adds whole nanoseconds and leaves the increment, and so the byte time, unchanged. At 25 Gb/s it is floor(increment / 8) and at 10 Gb/s floor(increment x 5 / 16), both in units of 2^-32 ns (0.32 ns and 0.8 ns at the nominal rate).

A frame that starts with /S/ in lane 0 carries its SFD in lane 7 of the same word. A frame that starts with /S/ in lane 4 carries its SFD in lane 3 of the next valid word. The SFD time of a transmitted frame is the time now of the cycle in which the word carrying the SFD is at ``xgmii_txd``, plus the SFD lane times the byte time, with carries from the fraction into nanoseconds and from nanoseconds into seconds. The transmit completion record carries this value.

The receive timestamp is computed the same way from the cycle in which the word carrying the SFD was at ``xgmii_rxd`` with ``xgmii_rx_valid`` high. The receive completion record carries it.

The /S/ time of a frame is taken in the same way from the word that carries /S/, with lane 0 or lane 4. Launch times and timestamps refer to the SFD. Gate openings and closes are wire times: every byte of a gated frame, from /S/ to the end of its gap, lies within a window of its class (see "Release rules").

Release-to-SFD latency
~~~~~~~~~~~~~~~~~~~~~~

A frame is released in one cycle, and the word carrying its SFD reaches the pins exactly L cycles later, where L is the TX_LATENCY register. L is the same for every cipher suite, confidentiality offset, SecTAG form, frame length, start lane, link rate and receive load, for every segment kind of frame preemption with the SMD in place of the SFD (see "Segments"), and with preemption active or not. It is at most 32. For a lane-0 start the /S/ word is the SFD word. For a lane-4 start the /S/ word is the valid word before it.

Launch rounding
~~~~~~~~~~~~~~~

The possible SFD times are the start positions: two per valid word (lane 0 and lane 4 starts), 1.28 ns apart at 25 Gb/s and the nominal rate. A frame of a class with CTRL.LAUNCH set and a descriptor with FLAGS.LAUNCH is released at the position whose SFD time is nearest its launch time. Each position owns the half-open interval from half way to the previous position up to, but not including, half way to the next one. Where two positions have SFD times s1 < s2, the boundary between them is ceil((s1 + s2) / 2) in units of 2^-32 ns, so a launch time exactly on a midpoint belongs to the later position. At 25 Gb/s, for a decision that sees time ahead T and byte time b, the lane-4 position of that word has SFD time T + 3b and its lane-0 position T + 7b, and the boundary between them is T + 5b. The boundary between the lane-0 position and the lane-4 position of the next word, whose time ahead and byte time are T' and b', is ceil((T + 7b + T' + 3b') / 2). Without a slew it lies (increment mod 8) / 2 units of 2^-32 ns before T' + b', and while a forward slew adds a nanosecond between the two words it lies half a nanosecond further before it.

At the nominal rate this places every SFD within +/-0.64 ns of its launch time. With a positive rate adjustment the positions are more than 1.28 ns of clock time apart, and the bound becomes a quarter of the increment (0.64064 ns at +1000 ppm). At 10 Gb/s only valid words carry positions, the largest distance between positions is 4.48 ns, and the bound is +/-2.24 ns.

The /S/ time of a position, for a decision that sees time ahead T and byte time b, is T for its lane-0 position. The /S/ of its lane-4 position lies in lane 4 of the previous valid word, so its /S/ time is T_p + 4b_p, with T_p and b_p the time ahead and the byte time of that word. A launch-time frame of a gated class is sent only when the /S/ time of its position is at or after the opening of its window (see "Release rules"). Every launch time that lies at least X after an opening belongs to a position whose /S/ time is at or after that opening, so the launch times of the first position of a window begin no later than X after its opening. X is the increment plus one byte time at 25 Gb/s and three increments plus one byte time at 10 Gb/s, which is 2.88288 ns and 8.48848 ns at +1000 ppm. While a forward slew runs each increment can grow by a nanosecond, and X is 3.88288 ns and 11.48848 ns.

A launch-time frame completes as LATE when its launch time belongs to a position that has already passed when the frame reaches the head of its queue. A frame of another class is released only if its end, gap included and rounded up to the next position, is no later than the /S/ position of the earliest pending launch-time frame.

Launch precision, the launch barrier and the release-to-SFD latency are the same with gates, shapers, rate changes and the clock-change hold in use. The gate rules only decide whether a launch-time frame is sent at its position or completes as GATE, and never move it to another position, also when a later position would pass them. The end of a frame that the launch barrier compares is the end bound E of "Gate list", so while a forward slew runs the barrier allows for the slew allowance K as well. The positions of every cycle are taken from the time ahead and increment of that cycle, and time now replays time ahead exactly, so a rate change keeps every launch within the bound of "Launch rounding" from the first cycle in which it reaches time ahead.

Wire length
~~~~~~~~~~~

The scheduler counts each frame on the wire as FRAME_LEN + 4 (FCS) + 8 (preamble and SFD) + 12 (minimum gap) bytes, plus 8 (SecTAG), 8 more with an SCI, and 16 (ICV) for a MACsec frame.

Every SC and SA setting of a MACsec frame is taken from the active tables of its release cycle r (see "Release rules"). These are the SecTAG form (INCLUDE_SCI), ES, SCB, CONFIDENTIALITY, OFFSET and the SCI of its SC, the AN (ENCODING_AN) and the suite of the SA in slot 4s + AN. The register block announces an accepted SA_COMMIT one cycle before it copies the tables, so the decision in cycle r - 1 already sees the tables of cycle r. The frame is built with exactly those values, even when a table commit follows before it has left. The scheduler uses the same values for the wire length, the gate check, the too-long test, the end bound at the launch barrier, the shaper charge and the NO_SA decision. The frame has a usable SA when, in cycle r, its SC has ENABLE set and the SA of that AN has IN_USE set, and the TX_PN_EXHAUSTED bit of that SA is clear in cycle r - 1. Otherwise it completes as NO_SA in the decision of cycle r - 1.

The active tables show an SA_COMMIT from cycle w + 2, where w is the cycle of the last address or data handshake of its write. A commit therefore applies whole to every frame released in cycle w + 2 or later, and not at all to a frame released in cycle w + 1 or earlier. In terms of the release cycle r, a commit with its handshake in cycle r - 2 or earlier gives the new settings (or NO_SA), and one in cycle r - 1 or later gives the old settings. A launch-time frame holds the launch barrier for frames of other classes while its SA is usable in the active tables of their release cycle.

Gate list
~~~~~~~~~

The gate list follows the cycle timer, list execute and list config state machines of IEEE Std 802.1Q-2022, clause 8.6.9. The block keeps two lists of up to 128 entries, the operational list and the pending list, and swaps them at a list change. Every entry holds eight gate states (bit c for class c, 1 open) and a time interval in nanoseconds. The gate list works in whole nanoseconds of flat time. Its cycle timer and list execute run on the lead time, which in each cycle is the nanoseconds of time ahead plus LEAD_NS = 44 ns (the fraction is ignored). The lead makes the gates that a release decision sees those in force where the judged frame starts (see "Gate timing at the scheduler"). The commit reference, the lock, the no-list close time and GCL_STATUS.PENDING follow time ahead itself. Gates apply only to classes whose ring CTRL.QBV bit is set.

In the rules below, w is the cycle in which a register write completes its last address or data handshake. The engine sees a GCL_COMMIT or any admin write in cycle w + 2, and it compares it with the time ahead or the lead time of cycle w + 1 wherever a rule says that one of them "has reached" a time.

Cycles and entries
^^^^^^^^^^^^^^^^^^

The operational list repeats with its cycle time C (22 ns to 10^9 ns). Its cycle boundaries are T0 + kC for every integer k, where T0 is the time at which the list became operational, so the list is also defined before T0 (this matters only after a backward clock step). Within a cycle, entry n starts at the sum of the intervals of entries 0 to n - 1 and lasts its own interval. An entry that starts at or after C is not executed. An entry that would end after C is cut at C. When the intervals add up to less than C, the last entry holds its gates until the cycle ends. The executed entries therefore cover the cycle without a gap.

The engine follows a list at its fixed delay (see "Gate timing at the scheduler") only when every executed entry lasts at least GCL_MIN_ENTRY_NS = 8 ns and the cycle time is at least GCL_MIN_CYCLE_NS = 22 ns. An executed entry lasts its interval, except the last executed entry, which lasts from its start to C. An entry with an interval of 0 that starts before C is therefore too short unless it is the last entry of the list, and entries that start at or after C can have any interval. A commit of a list that breaks either bound is refused (see "List change"). The two figures follow from the engine's pace and the largest advance of the lead time, 3.56256 ns a cycle at +1000 ppm with a forward slew. The engine takes one entry every two cycles, in which the whole-nanosecond lead time moves by at most 8 ns. It takes a cycle start no earlier than five cycles after the previous one, in which the lead time moves by at most 18 ns, and GCL_MIN_CYCLE_NS keeps one cycle more as a margin.

A window of class c is a run of executed entries in which its gate is open, from the start of the first to the end of the last, written [opening, close) in whole nanoseconds. Consecutive open entries merge into one window, also across a cycle start and across a list change, and the window that reaches the end of a cycle continues into entry 0 of the next cycle. An entry that closes the class ends the window. The longest open window of each class in a list is computed with the same rule when the list is committed, in nanoseconds. A class whose gate is open in every executed entry has no longest window and is always open.

Gates while no list runs
^^^^^^^^^^^^^^^^^^^^^^^^

From the hard reset until the first list change, no list runs and the gates follow GCL_ADMIN_GATES. A write that sets a bit opens that gate at once. Its window opens at the lead time of cycle w + 1, and the first report that shows it open is that of cycle w + 8, which belongs to that lead time. A write that clears the bit of a gate that is open takes effect only later, because frames may already have been released under that gate with no close time. The engine then sets the no-list close time to the time ahead of cycle w + 2 plus 4,096 ns. Every gate that is open but cleared in GCL_ADMIN_GATES closes at that close time, and until then the engine reports that time as its close. A later write that clears another open gate moves the close time of all gates still waiting, and a write that sets a waiting gate again keeps it open. A pending list change ends the no-list gates at its change time. A step or a set of the clock makes every no-list gate that is open count as open since before the step. If ``ahead_stepped`` pulses in cycle s, the reports from cycle s + 1 on give such a gate the opening 0.

List change
^^^^^^^^^^^

A write of 1 to GCL_COMMIT takes the admin values (base time, cycle time, extension and length) and the admin list as they are at that moment. The reference time R is the nanoseconds of time ahead in cycle w + 2, plus 4,096 ns. The change time T is the first cycle boundary of the new list at or after the later of the admin base time and R. This is the admin base time itself when it is at or after R, and otherwise the admin base time plus the smallest whole number of admin cycle times that reaches R. At T the new list becomes the operational list and its entry 0 starts. The engine swaps the lists when the lead time reaches T, and from then on the OPER registers, the operational entries and GCL_STATUS.RUNNING show the new list. GCL_STATUS.PENDING is set from the commit until time ahead reaches T.

The block first copies the admin list into the pending list and computes its gate timing, which takes at most 270 cycles. When the admin base time is before R, a sequential unit then finds T by restoring division of R minus the base time by the cycle time. The list in force keeps controlling the gates during both steps. T becomes known at most 420 cycles after cycle w + 2, so well before it is reached.

While it computes the gate timing the block checks the list against the bounds of "Cycles and entries". The check of every commit ends in cycle w + 274, 272 cycles after the engine sees the commit, whatever the length of the list. A list that breaks the bounds is refused in that cycle. The change is dropped, GCL_STATUS.PENDING clears from cycle w + 275, GCL_STATUS.ERROR is set in cycle w + 276 and IRQ_SYS_CAUSE[2] in cycle w + 277. The write response of the commit is OKAY, because the refusal comes later. Until the refusal the change counts as pending and not locked, so an admin write that completes in cycle w + 272 or earlier cancels it (CANCELLED, no ERROR), and a commit that completes in cycle w + 272 or earlier replaces it (no ERROR for the replaced list). From the reports of cycle w + 283, GCL_DELAY + 2 cycles after the refusal, at the latest, the gates, their closes and the gates while no list runs are as they would be without the commit, except that a change which the commit replaced stays replaced, so no change is pending. A commit that waits for a locked change is checked from the cycle after the swap, and its check ends 272 cycles later. The list that the swap made operational keeps running if it is refused.

The cycle of the old list in which the change falls ends at T. The block makes the comparison T <= S + C + X, where S is the start of a cycle and C and X are the old list's cycle time and cycle-time extension (the GCL_ADMIN_EXT_NS value committed with the old list). It makes it first for the cycle in progress at the lead time when T becomes known and then at the start of every later cycle. The first cycle for which it holds ends at T instead of S + C. When T is before S + C the cycle is cut at T. When T is after S + C the last executed entry holds its gates until T, so the cycle is extended. The outcome does not depend on the exact moment T becomes known when C + X is below 2.9 us, or when no cycle that starts within 420 cycles after the commit satisfies the comparison.

Until the change is locked, a commit replaces it and any admin write cancels it. A replacing commit starts over with its own R, and the replaced change never takes place. A write to any admin register (0x0800 to 0x0818) or admin list entry cancels the change, sets GCL_STATUS.CANCELLED and IRQ_SYS_CAUSE[1], and the list in force keeps running. A new commit is needed.

A change is locked once T is known and time ahead has reached the lock time T - X - 4,096 ns, where X is the cycle-time extension of the list in force (0 while no list runs). A change whose lock time has already passed when T becomes known is locked in that cycle. The lock exists because every frame is released under gates reported at most 10 cycles earlier and lasts at most 2,052 wire bytes (1,645 ns at 10 Gb/s and -1000 ppm). A frame released before the lock therefore ends before T - X, which is the earliest time at which a cancel or a replacement could change the gates, because an extended cycle runs past its nominal end S + C only from T - X on. While the change is locked, and after the swap until time ahead reaches T, an admin write cancels nothing (it still updates the admin registers), and a commit waits for the swap. Such a commit takes R as the later of the time ahead in cycle w + 2 and T, plus 4,096 ns. It then counts as a new pending change, which an admin write can cancel until that change is locked in turn. A waiting commit can itself be cancelled by an admin write.

Gate timing at the scheduler
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The gate-list engine gives the release logic, for each class c, an open flag and the opening and close of the window it reports in flat nanoseconds, and a settling flag. The engine's outputs follow the lead time by a fixed delay of GCL_DELAY = 7 cycles. Both constants are defined in package ul_txsched_gcl_pkg.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Port
     - Width
     - Meaning
   * - gate_open
     - 8
     - Bit c set: the gate of class c is open at the lead time that the report belongs to.
   * - open_ns[c]
     - 64 each
     - Opening of the window of class c that contains that lead time, in flat nanoseconds. Meaningless while gate_open[c] is clear.
   * - close_ns[c]
     - 64 each
     - Close of that window in flat nanoseconds, all ones when the gate never closes. Meaningless while gate_open[c] is clear.
   * - window_max[c]
     - 64 each
     - Longest open window of class c in nanoseconds, all ones for no limit. Registered.
   * - settling
     - 1
     - The list position is being derived again after a clock step. Every gate reads closed.

When the flag of class c is set in a cycle, the gate of class c is open at every whole nanosecond x with open_ns[c] <= x < close_ns[c]. This holds under the list in force and under any list change that falls in that span. A commit, cancel or GCL_ADMIN_GATES write that the engine sees after that cycle can change the gates only from 4,096 ns after its own time ahead, which is longer than any frame lasts, so the promise always holds for x below the earlier of the close time and that point. The outputs show such a request at most GCL_DELAY + 1 cycles after the engine sees it.

LEAD_NS covers the ten cycles from the lead time sample to the time sample T of the decision that uses the report (GCL_DELAY and three more), and four more cycles by which the engine can take a cycle start late (see the exceptions below). That is 14 x 2.56256 ns at +1000 ppm. A further 7.84784 ns is kept, and the sum is rounded up to whole nanoseconds, so that without a slew the lead time of a report lies at least 17.37 ns after the time sample T of the decision that uses it. "Release rules" shows that the reported window is then the one in which the judged frame starts.

The close is the end of the current entry plus the time that the gate stays open in the following entries, wrapping into the next cycle. A known change at T counts as a close at T plus the time from the start of the new list's cycle to its first entry that closes the class. A class that the new list's entry 0 closes therefore closes at T, and a class that the new list never closes stays open. While T is not yet known, and in the cycle after a commit, the close is at most R.

The opening is the start of the first entry of the run of executed entries in which the gate of the class is open. The engine follows the entries in the order it executes them, so a run continues across a cycle start and across a list change at T, also when the old list's last cycle was cut or extended. In three cases the engine reports a later opening than the list gives, which is safe because it only shortens the window:

- The first list after a time in which no list ran opens its windows no earlier than its change time T.
- After a re-derivation (see "Clock steps") every window opens no earlier than the cycle boundary at which the engine restarts, and no earlier than time zero. A cycle start that the engine takes while entries of the ending cycle are still unloaded breaks every run of open entries, so a window open across it opens at that cycle start. Such a cycle start lies less than 1 us after the lead time plus 256 ns of the re-derivation, and the later opening lasts until the window closes, also after ``settling`` has fallen.
- While no list runs, a window opens as given in "Gates while no list runs".

For every list that a commit accepts (see "Cycles and entries"), the flag, opening and close of cycle t are those of the entry in force at the lead time of cycle t - GCL_DELAY, exactly. The bound checker asserts that the engine takes every entry end and cycle start in the first cycle that the lead time reaches it unless one of the exceptions below applies. The exceptions to the fixed delay are the following:

- A list change that cuts the old list's last cycle at T can leave a part before T that is shorter than GCL_MIN_CYCLE_NS, and a last entry shorter than GCL_MIN_ENTRY_NS. The commit cannot check this, because T depends on the time of the commit. The engine then takes T up to five cycles late, because it takes a cycle start no earlier than five cycles after the previous one and two cycles after an entry start. Until then it reports the old list's entry, whose close already counts the change, so the promise holds. Because every entry of the new list lasts at least 8 ns and takes the engine two cycles, it catches up within the following entries. Five cycles are at most 12.82 ns of lead time without a slew, which is less than the margin of "Release rules", so the late change alters no decision unless a forward slew runs. An extended last cycle is longer than the bounds and needs nothing.
- After a cancel or replace of a change whose time was known, which the engine sees in cycle w + 2, every gate reads closed in the reports of cycles w + 3 to w + 7.
- A cycle start that falls within four cycles after such a cancel or replace, after the change time becomes known, or after a re-derivation, is made up to four cycles late. LEAD_NS includes these four cycles, so a late cycle start changes no decision unless a slew runs.

The longest window given to the release logic is that of the operational list while no change is pending, and all ones while no list runs or for a class that is always open. While a change is pending it is, for each class, the larger of the longest windows of the operational and the pending list, and all ones if either list keeps the class always open. From the cycle after a commit reaches the engine until the pending list's gate timing is computed, or until the refusal of a list that breaks the bounds, and while a commit waits for a locked change, it is all ones. No frame that fits the new list is therefore refused before the change. The value takes the new list's alone one cycle after the swap.

Clock steps
^^^^^^^^^^^

A step or a set of the clock moves time ahead in one cycle, forward or backward. While a list runs or a change time is known, every gate reads closed from that cycle, and ``settling`` is set from the next cycle on. The engine first makes a pending change that the old lead time had reached or the new lead time has reached. It aborts any change search in progress, so the division unit is free, and finds the cycle boundary at or before the new lead time plus 256 ns, which can lie before time zero, from the operational list by restoring division (69 cycles). It waits for the lead time to reach that boundary if it lies ahead, restarts at entry 0 of that cycle, and catches up with the lead time one entry every two cycles. ``settling`` stays set until the engine has caught up, and then 5 cycles more while the close pipeline empties.

While it catches up, the engine takes a cycle start as soon as the lead time reaches it, also when entries of the cycle are still unloaded, so it walks at most the rest of one cycle and the entries of the next that the lead time has passed. With 128 entries of 8 ns at +1000 ppm and a forward slew this takes up to 272 cycles, and ``settling`` falls at most 384 cycles after the step reaches time ahead, at every increment within +/-1000 ppm (the bound checker asserts it). This is 72 cycles to the end of the division, at most 32 cycles of waiting for the boundary at -1000 ppm, the catch-up and the flush. The engine stops catching up after CATCH_UP_CYCLES = 320 cycles in any case.

A change whose time is not yet known takes a new reference time R (time ahead after the step plus 4,096 ns). A change whose time is known keeps it, and the comparison for the cycle that it ends is made again from the restart. The lock of a known change is compared again with the new time ahead, so a backward step can unlock it. This is safe because the scheduler lets the wire run empty before a step. Slews and rate changes keep time ahead monotonic and need no re-derivation. When no list runs and no change time is known, a step closes the gates only in the cycle it reaches time ahead and the cycle after.

Release rules
^^^^^^^^^^^^^

The scheduler judges the head of every class once per cycle and releases at most one frame per cycle, so every rule below is applied to the frame at the head of its class queue. Classes are served in strict priority, class 7 highest. A frame that completes with an error leaves its queue, and the next frame of that class is judged in its turn.

A decision is taken in cycle r - 1, and its command and release token appear in cycle r. The rules use these terms:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Term
     - Meaning
   * - T
     - Time ahead sampled in cycle r - 7, in 2^-32 ns. It equals the time now of the word that carries the SFD of a lane-0 start, and is the T of "Launch rounding".
   * - D
     - The engine delay, 7 cycles: the gate-list engine reports in cycle t the entry in force at the lead time of cycle t - D (see "Gate list").
   * - G
     - The report of the engine in cycle r - 10, which belongs to the lead time of cycle r - 17 (the nanoseconds of time ahead in cycle r - 17 plus 44). The gate of class c is open in G when the engine reports it open, with the window [O, C) of "Gate timing at the scheduler" (whole ns, C possibly no close).
   * - B
     - The /S/ time of the start position (see "Launch rounding"), in 2^-32 ns. It is T for the lane-0 position of the slot, and T_p + 4b_p for its lane-4 position, whose /S/ lies in the previous valid word.
   * - P
     - The frame's wire length in 4-byte positions, ceil(W / 4), where W is the wire length of "Wire length" (gap included).
   * - S
     - The frame's span, P x SPAN + BASE, with the constants below. It bounds the time from T to the end of the frame's gap at the largest increment of +1000 ppm, without a slew.
   * - N
     - The frame's span in cycles, floor(P / 2) at 25 Gb/s and floor(5P / 4) at 10 Gb/s. The frame's last word lies at most N cycles after the word of T.
   * - K
     - The slew allowance, min(L, N) ns, where L is ``ahead_slew_left`` in cycle r - 7. It is the most that a forward slew can add to time ahead between T and the end of the frame, and it is 0 while no forward slew runs.
   * - E
     - The end bound T + S + K.

.. list-table:: Span constants, in units of 2^-32 ns
   :header-rows: 1
   :widths: 30 35 35

   * - Link rate
     - SPAN per position
     - BASE
   * - 25 Gb/s
     - 5,503,055,699 (1.28128 ns)
     - 0
   * - 10 Gb/s
     - 13,757,639,245 (3.20320 ns)
     - 5,503,055,698 (1.28128 ns)

A frame of a class with CTRL.QBV set passes the gate check at a start position when its gate is open in G, the /S/ time of the position is at or after the opening (O x 2^32 <= B), and E is no later than the close (E <= C x 2^32). Every byte of a frame that passes, from /S/ to the end of its gap, then lies in the window. The same end bound E is used for a lane-0 and a lane-4 start, so for a lane-4 start the close side is conservative by the wire time of four bytes, which is at most 4.48448 ns at 10 Gb/s. S takes every position at 1.28128 ns (25 Gb/s) or 3.20320 ns (10 Gb/s, plus 1.28128 ns once), the position time at +1000 ppm rounded up, so E can also lie after the end of the gap by 0.1 % of the span at the nominal rate and 0.2 % at -1000 ppm, by the rounding of the wire length up to whole positions, and at 10 Gb/s by BASE. A class without CTRL.QBV ignores the gates.

Without a slew, and while the engine keeps its fixed delay, the lead time that G belongs to lies after T + 17.37 ns and no later than T + 18.43 ns, at both rates and at every increment from -1000 to +1000 ppm. This is after B, which is never later than T, and before the end of every frame (S is at least 26.9 ns). G therefore shows the window in which the frame starts whenever the span from B to E lies in one, and the check is exact: a frame passes at a start position exactly when a window [O, C) of its class has O x 2^32 <= B and E <= C x 2^32. The 17.37 ns also cover the exceptions to the fixed delay of "Gate timing at the scheduler" when no slew runs, which are at most four cycles (10.25 ns) for a late cycle start and five cycles (12.82 ns) for a change after a cut cycle.

A launch-time frame is judged at its launch position only. It passes there when the /S/ time of that position is at or after the opening, which holds for every launch time at least X after the opening (see "Launch rounding"). Otherwise it completes as GATE, also when its launch time equals the opening. A frame without a launch time takes the first start position whose /S/ time is at or after the opening, when its end bound fits there. The lane-4 and the lane-0 position of a slot share E, and E grows from slot to slot, so a frame that does not fit at that position fits at no later position of the same window.

While a forward slew runs, the lead time falls behind by the nanoseconds that the slew adds in cycles r - 16 to r - 7, up to 10 ns. It still lies after T + 7.37 ns, so the check stays exact. When the engine also takes a cycle start or a change late, the lead time of G can lie up to 10.44 ns before T. A start position whose /S/ time lies less than 10.44 ns after the opening can then fail the check, so a launch-time frame there completes as GATE and a frame without a launch time can start some positions later.

While a backward slew runs, the lead time can lie up to 10 ns later, no later than T + 28.43 ns. Only a frame of at most 22 positions at 25 Gb/s (88 wire bytes) is shorter than that, and such a frame whose end bound lies less than 1.6 ns before the close of its window can complete as GATE or wait.

A frame is too long for its class when floor(S / 2^32) + M is greater than the class's longest open window in the operational list, which the engine reports in whole ns. The margin M is 4 ns at 25 Gb/s and 9 ns at 10 Gb/s. It covers the rounding of S down to whole ns and the distance from the opening to T of the first start position whose /S/ time is at or after the opening. Because the position before that one starts before the opening, the distance is less than the largest spacing of two valid words, one increment at 25 Gb/s (2.56256 ns at +1000 ppm) and three increments at 10 Gb/s (7.68768 ns). Every frame that is not too long therefore fits its class's longest window at its first start position when no other class holds the wire and no slew runs. A frame with floor(S / 2^32) + M equal to the longest window is not too long, and one with floor(S / 2^32) + M one nanosecond above it is too long. The slew allowance K is not part of this test. While a forward slew runs, a frame that is not too long can wait until K has become small enough, at the latest until the slew ends. A class that is always open, or any class while no list runs, has no longest window and no frame of it is too long. Because every accepted list is followed at the fixed delay, a frame that is not too long waits for its gate at most until the next occurrence of its class's longest window on a free wire without a slew.

Each class queue shows one frame at a time. When the decision on a frame of a class is taken in cycle d and the buffer already holds the next frame of that class, the next frame is shown in cycle d + 4 and first judged in cycle d + 8.

The launch barrier counts the heads with FLAGS.LAUNCH, an OK status and a usable SA of the classes with CTRL.LAUNCH set. Its minimum is pipelined, so when this set of heads changes, the decisions of five consecutive cycles release no frame without a launch time. A further change starts the five cycles again. Launch-time frames and error completions are not held. The first decision that is held depends on the change:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Change of the set
     - First held decision
   * - A launch-time head is shown in cycle x
     - Cycle x + 4, the first that judges it
   * - The decision of cycle d releases a launch-time head or completes it with an error
     - Cycle d + 3
   * - A CTRL write that completes in cycle w changes LAUNCH of a class whose head has FLAGS.LAUNCH
     - Cycle w + 6

The scheduler takes a decision in cycle d only when all of the following hold. Otherwise no class is released and no error completes in that cycle.

- CTRL.TX_ENABLE is 1 and no TX soft reset is in progress (from the write that starts it until it has cleared).
- The counter sweep has ended and d is later than cycle SWEEP_CYCLES, where cycle 0 is the first cycle after the hard reset in which ``rst_n`` is high. STATUS.SWEEP_BUSY reads 1 in cycles 0 to SWEEP_CYCLES - 1, so the first decision can come in the second cycle after the sweep.
- The completion queue has a free entry. It holds 16 entries. Every decision takes one, and the entry is freed in the cycle its record leaves toward the transmit DMA. Records leave in decision order, and a sent frame's record waits for its SFD timestamp.
- No held clock adjustment stops decisions: none from cycle w + 5 of the adjustment to cycle s + 10, where s is the cycle in which ``ahead_changed`` pulses (see "Time now and time ahead").
- For a class with CTRL.QBV set, ``settling`` was low in cycles d - 9 to d - 1. ``settling`` is bounded (see "Clock steps") but its fall is not given to the cycle, so outcomes of Qbv classes during the first 393 cycles after a step or set while a list runs are not defined exactly.

An error completion takes no wire time, so it does not wait for a start position. A frame that completes with an error is decided in the first cycle, from the cycle in which it is first judged, in which a decision is taken for its class, no class is released and no higher class completes with an error. This is the same at both rates, and at 10 Gb/s it includes the cycles whose slot has no valid word. In such a cycle a launch-time frame completes as LATE when its launch time lies before the interval of the lane-4 position of the next valid word, which is the end of the interval of the lane-0 position of the last valid word. The GATE outcome and the LATE outcome on a busy wire need a start position and are decided only in cycles with a valid word. A class whose frames all complete with errors on an otherwise idle scheduler therefore retires one every 8 cycles exactly, at both rates. A launch-time frame that waits behind k such frames of its class is judged 8k cycles after the first of them, and completes as LATE if its position has passed by then. This matters after a forward step or set, which can make many queued launch times pass at once.

The outcome of a frame at the head of a class with CTRL.QBV set is decided in this order. The first row that applies decides.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Outcome
   * - The engine reported ``settling`` in any of the 9 cycles before the decision
     - No decision for the class. Its frames wait, launch-time frames included.
   * - The frame's status from the buffer is not OK, or it has no usable SA (see "Wire length")
     - Completes with that status, or NO_SA, as for any class.
   * - The frame is too long for its class
     - Completes as TOO_LONG at once, also when it has a launch time.
   * - Launch-time frame whose launch position has passed
     - Completes as LATE.
   * - Launch-time frame at its launch position that fails the gate check there
     - Completes as GATE.
   * - Launch-time frame at its launch position while the wire is busy
     - Completes as LATE.
   * - Launch-time frame at its launch position otherwise
     - Released at that position.
   * - Frame without a launch time that fails the gate check at every free start position of the slot
     - Waits. It is judged again in the next cycle.
   * - Frame without a launch time otherwise
     - Released under the other rules (wire free, launch barrier, shaper) at the lane-4 position when that is free and passes the check, else at the lane-0 position.

The proofs in ``dv/formal/gate`` show by k-induction, at depth 14 at 25 Gb/s and at depth 16 at 10 Gb/s over every word phase with a constant increment, that the check passes a frame exactly under the rule above, and that no closed nanosecond overlaps the span from B to E of a frame that passes, for every engine report that keeps the promise of "Gate timing at the scheduler". The bound checker of the scheduler asserts the same of every release.

When a list change is pending, the engine reports the change time as a close for every class that the new list's first entry closes. A frame of the old list that would end across the change therefore completes as GATE if it has a launch time, and waits for the new list if it has none. Launch-time frames due after the change are judged against the new list.

After a step or a set of the clock the engine re-derives the list position and reports ``settling`` until it has caught up with time ahead. All gates read closed meanwhile. No decision is taken for a class with CTRL.QBV set in a cycle d when ``settling`` was high in any of the cycles d - 9 to d - 1. When it ends, each waiting launch-time frame is judged at the first slot, and one whose position has passed completes as LATE. A launch-time frame that waits in this way keeps its place in the launch barrier, so frames without a launch time of other classes are released only if they end before its position, and not at all once its position has passed. Launch-time frames of classes without CTRL.QBV are released at their positions as usual.

Release of shaped classes
^^^^^^^^^^^^^^^^^^^^^^^^^

A frame without a launch time of a class with CTRL.CBS set is released only while its shaper allows the class (credit of zero or more). A launch-time frame of such a class is released at its position whatever the credit, and its wire time is counted as sending like that of any other frame. The shaper sees each release in the cycle the frame is released, with its wire length W, and sees a class as waiting while its queue has a frame at the head. For a class with CTRL.QBV set the shaper sees in cycle t the gate state that the engine reports in the same cycle, which is the gate at the lead time of cycle t - 7 (see "Gate timing at the scheduler"), and for any other class it sees an open gate.

Mode changes while frames are queued
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The LAUNCH, QBV and CBS bits of a class ring's CTRL register may change while frames of the class are queued. Let w be the cycle in which the CTRL write completes its last address or data handshake. The scheduler sees the new bits from cycle w + 2. Every decision taken in cycle w + 6 or later (command in cycle w + 7 or later) uses the new LAUNCH and QBV bits, and every earlier decision uses the old ones. The shaper applies a change of CBS to its allow signal from the same decision, cycle w + 6. Frames are never reordered by a change. A change of LAUNCH while the head of the class has FLAGS.LAUNCH changes the heads that the launch barrier counts, so the decisions of cycles w + 6 to w + 10 release no frame without a launch time (see "Release rules").

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Change
     - Effect on queued frames
   * - LAUNCH cleared
     - Frames with FLAGS.LAUNCH are sent as frames without a launch time, and leave the launch barrier. A waiting frame leaves at the earliest with the decision of cycle w + 11.
   * - LAUNCH set
     - Frames with FLAGS.LAUNCH wait for their positions. One whose position has passed completes as LATE.
   * - QBV set
     - The gate rules apply to every decision from cycle w + 6 on. A frame released by an earlier decision is not stopped, so until it ends its bytes may lie outside the class's windows.
   * - QBV cleared
     - Frames are released without regard to the gates from cycle w + 6 on.
   * - CBS set or cleared
     - The shaper holds or stops holding the class from the decision in cycle w + 6. Its credit follows the shaper's own rules.

The rule that no byte leaves while its class's gate is closed therefore covers every frame whose release decision was taken while CTRL.QBV was set, as the scheduler sees it four cycles before the decision. A frame released before QBV was set is outside it.

Credit-based shapers
~~~~~~~~~~~~~~~~~~~~

Two shapers follow the credit-based shaper algorithm of IEEE Std 802.1Q-2022, clause 8.6.8.2. Shaper n serves the class named by its field of CBS_CLASS, and it is active while that class has CTRL.CBS set in its transmit ring registers. A class with CTRL.CBS set that neither shaper names is not shaped. When both fields name the same class, shaper 0 serves it and shaper 1 is inactive.

A frame of a shaped class is released only while the credit of its shaper is zero or more. A shaped class whose credit is negative is passed over, and a lower class can be released in its place. Strict priority among the classes is otherwise unchanged.

Credit is a signed value in units of 2^-16 bytes. The limits are HI = CBSn_HI_CREDIT x 2^16 and LO = CBSn_LO_CREDIT x 2^16. The credit is wide enough that no sum or difference below overflows, so you can model it with plain integers. After the hard reset every register of the shapers is zero, and a shaper with both limits at zero never holds its class back. HI is never negative and LO is never positive, because the register block refuses writes that would make them so (see Scheduler registers).

Slopes and wire time
^^^^^^^^^^^^^^^^^^^^

Both slopes are given per cycle of ``clk`` at either rate. The credit is updated in every cycle, also in the cycles in which ``xgmii_tx_valid`` is low at 10 Gb/s. A frame counts as sending for its wire time in the release-time domain, starting in the cycle in which it is released. Its length in bytes is the scheduler's wire length (see Wire length), so the preamble, FCS, minimum gap and MACsec overhead are charged to the class. One byte takes 1/8 of a cycle at 25 Gb/s and 5/16 of a cycle at 10 Gb/s.

The port moves 8 bytes per cycle at 25 Gb/s and 3.2 bytes per cycle at 10 Gb/s. For a reserved rate of R bit/s you program

- IDLE_SLOPE = round(R x 2.56 ns / 8 x 2^16), which is round(R x 2.097152 x 10^-5),
- SEND_SLOPE = round(P - IDLE_SLOPE), where P is 524,288 at 25 Gb/s and 209,715.2 at 10 Gb/s.

Write the slopes again when you change RATE_10G. A class that always has a frame waiting and its gate open, and whose credit is never clipped at HI, sends IDLE_SLOPE / (IDLE_SLOPE + SEND_SLOPE) of the line rate. Over any window, the wire bytes of its frames then differ from that share of the window by at most HI_CREDIT - LO_CREDIT bytes plus one frame.

.. list-table:: Slopes for example reservations
   :header-rows: 1
   :widths: 25 25 25 25

   * - Line rate
     - Share
     - IDLE_SLOPE
     - SEND_SLOPE
   * - 25 Gb/s
     - 20 % (5 Gb/s)
     - 104,858
     - 419,430
   * - 25 Gb/s
     - 5 % (1.25 Gb/s)
     - 26,214
     - 498,074
   * - 10 Gb/s
     - 20 % (2 Gb/s)
     - 41,943
     - 167,772
   * - 10 Gb/s
     - 5 % (0.5 Gb/s)
     - 10,486
     - 199,229

Wire times are counted in sixteenths of a cycle. A frame of B wire bytes lasts W = 2B sixteenths at 25 Gb/s and W = 5B at 10 Gb/s. Each shaper keeps the fraction F (0 to 15 sixteenths) that the previous frame of its class left over. A released frame sends for N = floor((W + F) / 16) whole cycles, and F becomes (W + F) mod 16. The sending time summed over many frames is therefore exact to within one cycle.

Credit update
^^^^^^^^^^^^^

Each active shaper applies the first rule that matches, once per cycle. A class is waiting while it has a frame at the head of its queue that has not been released. Its gate is open when the gate-list engine reports it open in that cycle (see "Release of shaped classes"), and always for a class without CTRL.QBV.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - New credit
   * - The class sends (one of the N cycles of one of its frames)
     - max(credit - k x SEND_SLOPE, LO), with k as described below
   * - Not waiting, and the credit is above zero
     - 0
   * - Gate closed
     - Unchanged
   * - Waiting
     - min(credit + IDLE_SLOPE, HI)
   * - Not waiting, and the credit is zero or below
     - min(credit + IDLE_SLOPE, 0)

The debit of a frame is N x SEND_SLOPE. The shaper takes it in steps of k = min(4, debit cycles left) send slopes per cycle, starting in the release cycle, and k is 0 in the remaining cycles of the frame. This avoids a multiplier and gives the credit at the end of the frame that a continuous fall at the send slope would give, clipped at LO. A release of the class while an earlier frame of the class still sends adds its N cycles and its debit to those that are left.

The release decision reads a registered copy of the credit sign. The decision of cycle t + 4 sees the credit after the update of cycle t. A frame released in cycle r therefore has its whole debit seen by the decisions from cycle r + ceil(N / 4) + 3 on. The shortest frame (84 wire bytes) has N of at least 10 at 25 Gb/s and 26 at 10 Gb/s, so the debit is seen before the frame ends.

Gate list and launch time
^^^^^^^^^^^^^^^^^^^^^^^^^

IEEE Std 802.1Q-2022, clause 8.6.8.2, lets the credit rise at the idle slope only while the class does not transmit and its transmission gate is open. The credit of a Qbv class is therefore frozen while its gate is closed. It still rises while the gate is open but a frame cannot finish before the close. The rule for an empty queue applies also while the gate is closed, so positive credit returns to zero when the queue empties. Because credit is gained only while the gate is open, the same clause has you scale the idle slope by the cycle time over the time for which the gate of the class is open in one cycle.

A frame of a Qbv class is released only if it ends before its gate closes, so a shaped class never sends while its gate is closed.

A launch-time frame (CTRL.LAUNCH set and FLAGS.LAUNCH in the descriptor) of a shaped class is released at its launch position whatever the credit, because its launch time decides its start. Its wire time counts as sending like that of any other frame, and the class counts as waiting while the frame waits for its launch time. Frames of the class without FLAGS.LAUNCH wait for credit as usual.

Changes at run time and resets
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The update of a cycle uses the register values of that cycle, so a write is used from the cycle of its write response on, at the latest. You can change the slopes and limits at any time. The rules of the table use the new values from the next update on, so debit steps that are left use the new SEND_SLOPE, and a credit outside new limits is clipped only by a rule that names the limit.

A shaper is cleared when it becomes inactive (CTRL.CBS of its class is written to 0, or the other shaper takes its class), when its class in CBS_CLASS changes, at a TX soft reset, and at the hard reset. Clearing sets the credit and the left-over fraction to zero and ends any frame the shaper counts as sending. A frame released in the cycle of a clear is not counted, and neither is a frame released while the shaper was inactive. A shaper whose class is unchanged by a CBS_CLASS write keeps its credit. An RX soft reset does not affect the shapers.

10 Gb/s word pattern
~~~~~~~~~~~~~~~~~~~~

At 10 Gb/s the block sends a word in phases 0 and 2 of a free-running modulo-5 counter, so ``xgmii_tx_valid`` repeats the pattern 1, 0, 1, 0, 0. The counter runs from the hard reset and is not affected by soft resets or rate changes.

Resets
------

The hard reset (``rst_n`` low) resets the whole block. After it ends, the counter memories are cleared one row per cycle for SWEEP_CYCLES cycles (STATUS.SWEEP_BUSY). Receive input is ignored, the scheduler takes no transmit decision and counter reads wait until the sweep ends (see "Counter resets and the sweep"). A register access may be offered in the first cycle after ``rst_n`` goes high. Its handshake completes one cycle later, because the ready signals come from flops.

The hard reset does not wait for the AXI4 transactions of the manager port that are outstanding when ``rst_n`` falls, and after it the block would take a late response as one to its own later requests. The subordinate side of the AXI4 manager port must therefore be reset with ``rst_n``, or a TX soft reset and an RX soft reset, with CTRL.TX_ENABLE and CTRL.RX_ENABLE at 0, must first end every transaction. No response to a transaction issued before a hard reset may arrive after it.

A soft reset clears one direction and leaves everything else running.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Reset
     - Clears
     - Keeps
   * - Hard reset
     - Everything, including keys, SA tables, PN state, gate lists, the clock and the counters.
     - Nothing.
   * - TX soft reset
     - Descriptor prefetch, staging, page store, class queues, the completion queue, the shaper credits, the transmit ring HEAD and TAIL and TXC_HEAD and TXC_TAIL. A suspended preemptable frame is abandoned (see "Mode changes and resets").
     - Registers other than those, SA tables, keys, PN state, the gate lists, the clock and the receive direction.
   * - RX soft reset
     - The receive frame buffer and records, the buffers and descriptors that the receive DMA holds, write combining, the receive ring heads and tails, and DROPS.
     - Registers other than those, SA tables, keys, PN state, the replay state, the clock and the transmit direction.

A TX soft reset first stops new releases and new AXI requests of the transmit DMA. It then waits until every outstanding transmit AXI transaction has completed and the frame on the wire has ended with its /T/, and only then clears. Records that wait for room in the completion ring do not hold the reset back, and the clear drops them. STATUS shows each soft reset until it has finished, and the CTRL bit clears itself at the same time.

An RX soft reset stops the receive DMA, waits until its outstanding AXI transactions have completed, and then clears the receive direction in one cycle. If w is the cycle in which the CTRL write completes its last address or data handshake, the clear comes in cycle w + 5 when the receive DMA has no AXI transaction outstanding or being issued, and later otherwise. RX_SOFT_RESET and RX_IN_RESET read 1 from cycle w + 2 up to and including the clear cycle. The receive MAC and SecY go on taking frames until the clear. After it the receive direction is as after a hard reset, except for what the table keeps. Every frame without a written completion record is dropped with no record. This includes the frame being received and a frame whose commit falls in the clear cycle, which is not counted and moves no next PN. Frames committed before the clear stay counted, and the next PN they set stays. The AES-GCM engine takes no receive request in the clear cycle and drops every receive context load, keystream block and tag still in its pipelines, so no later frame uses them. The last of these blocks would have returned 15 cycles after the clear. Transmit work and the derivation of H for a newly written key go on. A frame can start in the cycle after the clear.

No port accepts a transfer while the logic behind it is in reset. The AXI4-Lite ready signals, ``m_axi_rready`` and ``m_axi_bready`` are low during the hard reset. The transmit pins send idles, receive input is ignored, and the DMA of a direction in soft reset issues nothing new.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Key install into a slot whose active SA entry is in use
     - Refused with SLVERR, KEY_STATUS.REFUSED and IRQ_SYS_CAUSE[3]. Nothing is written.
   * - Key install while another install is busy
     - Refused in the same way.
   * - Key install into the key slot of a preemptable frame in progress (MM_STATUS.TX_SUSPENDED 1)
     - Refused with SLVERR, KEY_STATUS.REFUSED and IRQ_SYS_CAUSE[3], as for a slot whose SA is in use, until the frame's record has entered the completion queue (see "State of a suspended frame"). Nothing is written.
   * - MM_CTRL or MM_CLASS_MAP write while a preemptable frame is in progress
     - The write is taken, and the register and MM_STATUS show it at once. The scheduler applies the new ENABLE, ADD_FRAG_SIZE and class map, and the ACTIVE that follows from them, from the first start position at which no preemptable frame is in progress. The frame in progress ends with the settings it started with.
   * - SA commit while frames of a changed SA are in flight
     - A transmit frame is built wholly with the SC and SA settings of the active tables in its release cycle r (see "Wire length"). A commit whose write handshake falls in cycle r - 2 or earlier gives the new settings, or NO_SA when the SA is no longer usable, and a commit in cycle r - 1 or later gives the old ones. A receive frame whose SA generation changed while it was in flight is handled as a frame with no usable SA.
   * - SA commit naming an SA without an installed key
     - The whole commit is refused (SA_STATUS.COMMIT_REFUSED) and nothing is copied.
   * - SA taken out of use and put back without a new key
     - Its next PN is kept, so no PN repeats under one key. Only a key install loads the next PN.
   * - Transmit SA exhausts its PNs while frames of its SC are queued
     - The SA stops after its last PN, TX_PN_EXHAUSTED and IRQ_SYS_CAUSE[0] are set, and later frames of the SC complete as NO_SA until the encoding AN is changed to an SA in use.
   * - Admin gate-list write while a change is pending and not locked
     - The pending change is cancelled (GCL_STATUS.CANCELLED, IRQ_SYS_CAUSE[1]) and the list in force keeps running.
   * - Gate-list commit while a change is pending and not locked
     - The new commit replaces the pending one, with its own reference time.
   * - Gate-list commit of a list that breaks the bounds of "Cycles and entries"
     - Answered with OKAY, then refused in cycle w + 274 (GCL_STATUS.ERROR, IRQ_SYS_CAUSE[2]). The list in force keeps running, and a change that the commit replaced stays replaced, so no change is pending.
   * - Admin gate-list write or commit that completes by cycle w + 272 of a commit that is refused
     - The write cancels the change (GCL_STATUS.CANCELLED, IRQ_SYS_CAUSE[1]), or the commit replaces it, and the refused list sets no ERROR.
   * - Admin write or commit while the change is locked (time ahead at or after T - X - 4,096 ns)
     - The change takes place. A write cancels nothing, except a commit that waits. A commit waits for the swap, takes R from the later of its own time ahead and T, and then becomes a new pending change.
   * - GCL_ADMIN_GATES write that closes an open gate while no list runs
     - The gate closes 4,096 ns after the write's time ahead, and the engine reports that time as its close until then.
   * - Operational entry read while the engine reads the list
     - The engine goes first, and the read waits at most one cycle for a free cycle. The read returns the entry of the list in force in the cycle it is made, so a read that meets a list change returns the old or the new list, never a mix. GCL_OPER_GATES_n and GCL_OPER_INTERVAL_n are separate reads and can straddle a change.
   * - Clock step or set while a change is pending
     - A change that time ahead has reached, before or after the step, is made first. Otherwise a change whose time is known keeps it, and a change still being prepared gets a new reference time.
   * - Step, slew or rate write while another adjustment is in flight
     - Cannot happen. The register block accepts no access until the first has reached time now.
   * - Time read during a step
     - The read is accepted only after the step has reached time now, so it returns the stepped time.
   * - Ring TAIL write while the DMA reads the ring
     - The order is free. The DMA samples TAIL as a whole 16-bit value and fetches only entries below the value it sampled.
   * - Ring base or size write while the ring is enabled
     - Refused with SLVERR.
   * - TXC_ADDR_L, TXC_ADDR_H or TXC_SIZE write while completion records wait to be written, also with CTRL.TX_ENABLE 0
     - Refused with SLVERR while a record taken from the scheduler has not been written (see "Transmit ring registers"). Records still in the scheduler are written to the ring as configured when they are taken.
   * - TXC_HEAD write while records are being written
     - The order is free. A record is written only when the ring has room by the value of TXC_HEAD sampled before its burst.
   * - The page store refuses the frame at the head of a ring (see "Page store") while other rings have frames posted
     - The refused ring is skipped without moving its HEAD, and the other rings are served. The skipped descriptor is offered again once its class shows a free record and a ``room_pages`` of at least its P, ahead of any lower class that is waiting.
   * - Two classes ask to admit a frame in the same cycle
     - Cannot happen. The page store has one admission port.
   * - A class returns pages or a record in the cycle in which the DMA asks to admit a frame of that class or of another class
     - The request is judged on the counts at the start of the cycle. Returned pages count from the cycles given in "Page store", so the frame may be refused and offered again later. It is never admitted with fewer than its P pages and one record.
   * - The scheduler changes the ``held`` bit of a class in the cycle in which the DMA asks to admit a frame of that class
     - The request is judged on the store's copy of the bit, which still holds the earlier value, so it gets the earlier share. The class shows a ``room_pages`` of 0 in the next cycle, and a refused frame is offered again once the room under the new share allows it.
   * - Counter read during an update of the same counter
     - The read returns the value before or after the update, never a mix. Both halves of a 64-bit counter come from one snapshot taken at the low-word read.
   * - Back-to-back frames that update the same counter
     - Every update is applied. Updates of one counter take effect in frame order.
   * - Counter read while the counter's frame is still in the pipeline
     - The order is free. A frame is counted some cycles after its commit (receive) or its release or completion (transmit), and a read may return the value before it. Every count is applied within 64 cycles of its frame's commit, release or completion.
   * - Counter read during the sweep
     - The read waits until the sweep has ended and then returns the swept value.
   * - Receive frame for a ring with no posted buffer
     - The frame is discarded and counted in that ring's DROPS, and IRQ_RX_CAUSE[2] is set. Frames for other rings are not delayed.
   * - Receive ring disabled (CTRL.ENABLE cleared) and enabled again
     - While it is disabled its frames are handled as frames for a ring with no posted buffer. Buffer descriptors that the DMA fetched before, and the part of the current buffer left unused, are kept and used first when it is enabled again.
   * - Receive ring base or size write while the ring is disabled and the DMA holds its buffers or records
     - Refused with SLVERR, and nothing changes (see "Receive ring registers"). The DMA's hold is judged as it was one cycle before the write is taken. A write that follows a read showing CPL_HEAD equal to CPL_TAIL is therefore judged on an empty completion ring once no record waits. A buffer ring that has taken a frame stays held until an RX soft reset.
   * - Soft reset while an adjustment is pending
     - The adjustment completes. Soft resets never touch the clock.
   * - CBS_CLASS names the same class for both shapers
     - Shaper 0 serves the class. Shaper 1 is inactive and keeps a credit of zero.
   * - CTRL.CBS cleared, or CBS_CLASS changed, while a frame of the class is on the wire
     - The shaper is cleared, and the rest of the frame is not charged.
   * - Slope written while the debit of a frame is being taken
     - The debit steps that are left use the new slope.
   * - Launch-time frame of a shaped class with negative credit
     - Released at its launch position. Its wire time is charged as usual.
   * - Capture edge in the cycle in which a write clears CAP_STATUS.CAPn_EVENT
     - The new capture is loaded and CAPn_EVENT stays 1. CAPn_OVERRUN is not set.
   * - Capture edge while CAPn_EVENT is 1
     - The held time is kept, CAPn_OVERRUN and the interrupt cause are set.
   * - Write to a PERn or PPS_WIDTH_NS register while its output is enabled
     - Refused with SLVERR.
   * - PERn_EN set with settings out of range
     - The write is taken, PHC_STATUS.PERn_ERROR reads 1 and the output stays low.
   * - Step or set while a periodic output is settling
     - The settling starts again from the new step.
   * - INCR_FRAC or INCR_NS write that would put the increment outside the increment range
     - Refused with SLVERR. Neither register changes and no adjustment starts.
   * - INCR_NS or ADJ_PPB write while a released frame is on the wire
     - The new increment reaches time ahead in cycle w + 10 without a hold, and ``adj_pending`` stays low.
   * - Read of PHC_STATUS in the access that follows an adjustment
     - ADJUST_PENDING reads 0, because the adjustment has reached time now before its write response.
   * - Step, set or slew write while a released frame is on the wire
     - The adjustment waits until that frame, gap included, has left the wire. Decisions stop from the first cycle of ``adj_pending`` to cycle s + 10, where s is the cycle in which the change reaches time ahead.
   * - Step, set or slew write while the wire is empty
     - ``adj_clear`` rises in cycle w + 6, the change reaches time ahead in cycle w + 10 and decisions resume in cycle w + 21.
   * - Backward or forward step or set of any size
     - No wire or barrier state is kept in time, so frames posted after the step are released at their normal latency and the next held adjustment is granted at once on an idle wire.
   * - Rate change (INCR_NS, ADJ_PPB) while frames are queued or on the wire
     - No hold and no decision is stopped. Launch-time frames are released at their positions.
   * - Launch position due while decisions are stopped for an adjustment
     - The frame completes as LATE when decisions resume.
   * - Gate close, or a pending list change, during the time a frame would need
     - The frame is not released. With a launch time it completes as GATE, without one it waits.
   * - Launch-time frame at its position while the list is settling after a step
     - No decision until 9 cycles after ``settling`` falls, then LATE if its position has passed.
   * - Gate-list commit that changes the longest window of a class with a frame at its head
     - The frame is judged against the longest window that the engine reports at its decision, which is the larger of the two lists' while the change is pending.
   * - LAUNCH, QBV or CBS bit written while frames of the class are queued
     - Decisions from cycle w + 6 use the new bit (see "Mode changes while frames are queued"). The order of the class's frames is kept.
   * - Error completions (LATE, GATE, TOO_LONG, NO_SA, buffer errors) in a row at the head of one class
     - One every 8 cycles at most, while the buffer holds the next frame.
   * - Error completion at the head of a class while other classes send
     - The error completes in the next decision with no release, at the latest when the frame on the wire has ended. It never waits for a gate or for credit.
   * - Write that would make CBSn_HI_CREDIT negative or CBSn_LO_CREDIT positive, also through its byte strobes
     - Refused with SLVERR. The register keeps its value, and the shaper goes on with the old limit.

Receive rules
-------------

The receive path applies the secure frame verification of IEEE Std 802.1AE-2018, clause 10.6, and counts as in clause 10.7. Every frame is decided at its in-order commit, against the SA state as it is at that moment, so every result and counter equals a one-frame-at-a-time implementation. The next PN and the lowest acceptable PN (next PN minus RX_REPLAY_WINDOW, at least 1) change only when a frame with a valid ICV commits. Both can reach 2^64, so after a valid frame with PN 2^64 - 1 only PNs from 2^64 minus RX_REPLAY_WINDOW to 2^64 - 1 can still be accepted, until a key install loads a new next PN. For the XPN suites the upper 32 bits of the PN are recovered from the lowest acceptable PN. When the commit recovers different upper bits than the decryption used, the frame is treated as having a bad ICV.

The checks are made in this order, and the first that applies decides the frame.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Condition
     - Strict
     - Check
     - Disabled
   * - FCS or length error
     - Discard
     - Discard
     - Discard
   * - No SecTAG
     - Discard, NoTag
     - Deliver, UNTAGGED
     - Deliver, UNTAGGED
   * - Malformed SecTAG
     - Discard, BadTag
     - Discard, BadTag
     - Discard, BadTag
   * - Unknown SCI
     - Discard, NoSCI
     - Discard if C = 1, NoSCI, else deliver NO_SA
     - Discard if C = 1, NoSCI, else deliver NO_SA
   * - No SA in use for the AN, or the SA entry changed while the frame was in flight
     - Discard, NotUsingSA
     - Discard if C = 1, NotUsingSA, else deliver UNUSED_SA
     - Discard if C = 1, NotUsingSA, else deliver UNUSED_SA
   * - Disabled mode
     - 
     - 
     - Deliver with SecTAG and ICV removed if C = 0, UNCHECKED. A frame with C = 1 is discarded as NOT_VALID.
   * - PN below the lowest acceptable PN, with REPLAY_PROTECT
     - Discard, Late
     - Discard, Late
     - 
   * - ICV not valid
     - Discard, NotValid
     - Discard if C = 1, NotValid, else deliver INVALID
     - 
   * - PN below the lowest acceptable PN, without REPLAY_PROTECT
     - Deliver, DELAYED
     - Deliver, DELAYED
     - 
   * - Otherwise
     - Deliver, OK
     - Deliver, OK
     - 

The Late test comes before the ICV result, so a replayed frame with a bad ICV counts as Late. With REPLAY_PROTECT set, a recovered XPN beyond 2^64 - 1 counts as Late. Without it the recovered upper half wraps to zero and the frame is decrypted with that PN. A frame sent with another PN then fails its ICV check, and a frame sent with that PN counts as Delayed. A SecTAG whose PN field is zero is malformed (BadTag) unless the frame belongs to a known receive SC and the SA table entry of its AN has one of the XPN suites. With XPN a zero PN field is the lower half of a valid packet number, such as 2^33. A frame without an SCI in its SecTAG (SC = 0) and with ES = 1 has the SCI made of its source address and port number 1. With ES = 0 it belongs to the lowest-numbered enabled receive SC, and no SCI is compared, so its source address plays no part. A frame is decided by the validateFrames mode in force when it is parsed and the mode in force when it commits: a frame parsed in Disabled mode and committed in Check or Strict mode counts as having a bad ICV, and a frame committed in Disabled mode follows the Disabled row. A frame's SC is bound when its SecTAG is parsed, and its SA entry is read one cycle later. Let q be the cycle in which the word that holds byte 39 of the frame (byte 0 is the first destination address byte) is taken from ``xgmii_rxd``. An SA_COMMIT write with w at or before q + 1 is seen by the SC lookup, and one with w at or before q + 2 decides whether the SA is in use. A commit with w at or after q + 3 that changes the IN_USE or SUITE field of that SA entry while the frame is in flight makes it a frame with no usable SA. This is detected through the generation number and a per-frame flag that is checked every cycle, so a generation that wraps around is still seen.

For the XPN suites the commit can differ from a one-frame-at-a-time receiver in one case. A frame is parsed, and its upper PN half recovered, while earlier frames are still in flight. If an earlier frame then moves the lowest acceptable PN across a 2^32 boundary, the later frame was decrypted with the old upper half. The commit sees the different recovered half and treats the frame as having a bad ICV, where a one-frame-at-a-time receiver would have accepted it. This needs PNs that jump by nearly 2^32 between frames in flight, which a conforming transmitter never sends. The Murphi model of the receive pipeline found this case.

The receive MAC ends a frame longer than 2,040 bytes, FCS included, with a length error whatever MAX_FRAME holds, also when the frame ends in the word that takes it past 2,040 bytes. A frame cut off by RX_ENABLE or by the counter sweep ends with a code error and is discarded. A frame that starts while the receive buffer or the record queue lacks room for a maximum-length frame is discarded whole, counted as Overrun and sets IRQ_RX_CAUSE[3]. It gets no record.

Frame preemption
----------------

With frame preemption, the MAC merge sublayer of IEEE Std 802.3, clause 99, lets express frames interrupt preemptable ones, and the frame preemption parameters of IEEE Std 802.1Q-2022 tie it to the classes. MM_CLASS_MAP makes each class express or preemptable. Preemption is active (MM_STATUS.ACTIVE) while MM_CTRL.ENABLE is 1 and verification has succeeded or is disabled. While it is active, an express frame leaves as it would without preemption, and a preemptable frame leaves as one mPacket with SMD-S or, when an express frame needs the wire, as an initial fragment, one or more continuation fragments and a final fragment. At most one preemptable frame is in progress at a time, and an express frame is never preempted. While preemption is not active, every frame is sent as an express frame, whatever its class.

MACsec stays above the MAC merge sublayer. The SecY builds one protected frame, and cuts fall between its stream bytes. Because nothing on the transmit path waits for a handshake, a preemptable frame is released open-ended, and the scheduler decides at each legal boundary, one release lead ahead of the wire, whether the frame continues or is cut there. A cut is a command of its own, and every unit acts on it at a fixed offset from its cycle, as on a release.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Term
     - Meaning
   * - Stream bytes
     - The bytes of a frame as the SecY emits them, from the first destination address byte, with the SecTAG inserted and the ICV appended, FCS excluded. Stream byte 0 is the first of them.
   * - total_len
     - The number of stream bytes: FRAME_LEN + SecTAG (8, or 16 with an SCI) + 16 for a MACsec frame, FRAME_LEN without MACsec.
   * - aad_len
     - The stream bytes that the GCM AAD covers: 12 + SecTAG + the bytes sent in the clear. These are the confidentiality offset, or the whole user data when CONFIDENTIALITY is 0 or the offset is not below the user data length. For a frame without MACsec, aad_len = total_len.
   * - Segment
     - One mPacket of a frame on the wire.
   * - s
     - The first stream byte of a segment: 0 for the first segment, the cut byte for a continuation.
   * - a
     - The partner's addFragSize, MM_CTRL.ADD_FRAG_SIZE (0 to 3).
   * - Wire byte
     - A byte of a segment's wire, counted from its /S/ as wire byte 0.

Segments
~~~~~~~~

Every segment begins with 8 wire bytes of /S/, preamble and delimiter, carries its mData and ends with 4 bytes of FCS or mCRC, followed by at least 12 bytes of gap. The next /S/ is placed in lane 0 or lane 4. The mData of a segment are its stream bytes from s up to its end.

.. list-table:: Segment kinds
   :header-rows: 1
   :widths: 24 30 26 20

   * - Kind (``mp_kind_e``)
     - Wire bytes 0 to 7
     - Ends with
     - Timestamp
   * - Express frame (MP_EXPRESS)
     - /S/, six 0x55, SFD 0xD5
     - FCS
     - SFD time
   * - Initial fragment, or whole preemptable frame (MP_START)
     - /S/, six 0x55, SMD-S[i]
     - mCRC (initial fragment), FCS (whole frame)
     - SMD-S time, for the frame
   * - Continuation (MP_CONT)
     - /S/, five 0x55, SMD-C[i], fragment count k
     - mCRC, or FCS for the final fragment
     - None
   * - Verify (MP_VERIFY)
     - /S/, six 0x55, SMD-V 0x07
     - mCRC
     - None
   * - Respond (MP_RESPOND)
     - /S/, six 0x55, SMD-R 0x19
     - mCRC
     - None

.. list-table:: Delimiters and fragment count octets
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Index i or k
     - 0
     - 1
     - 2
     - 3
   * - SMD-S[i]
     - 0xE6
     - 0x4C
     - 0x7F
     - 0xB3
   * - SMD-C[i]
     - 0x61
     - 0x52
     - 0x9E
     - 0x2A
   * - Fragment count k
     - 0xE6
     - 0x4C
     - 0x7F
     - 0xB3

The frame index i counts preemptable frames modulo 4. The first MP_START after the hard reset or a TX soft reset has i = 0, and every later MP_START takes the next index. The continuations of a frame carry SMD-C with the index of that frame. The fragment count k is 0 in the first continuation of a frame and counts up modulo 4 in its later continuations. Express frames between the segments change neither count.

The mCRC of a segment is the FCS that all mData sent so far of its frame, this segment included, would have as a whole frame, with its first two bytes on the wire inverted. In the byte order in which this block holds an FCS, with its first byte on the wire in bits [7:0], the mCRC is the FCS XOR MCRC_INVERT (0x0000FFFF). This is the octet order that the IEEE 802.3br mPacket dissector of Wireshark 4.4 accepts. Continuations continue the running CRC of their frame, express frames between them do not disturb it, and the final fragment ends with the ordinary FCS of the whole frame's mData.

Verify and respond mPackets carry 60 bytes of zero mData (VERIFY_MDATA_BYTES) and an mCRC over those 60 bytes alone. They are built without MACsec, get no timestamp and never touch the running CRC of a suspended frame.

Every segment is released in one cycle, and its SMD word reaches the pins exactly L cycles later, where L is the TX_LATENCY register (see "Release-to-SFD latency"). The SMD word is the word that carries wire byte 7 of the segment, and for a continuation it carries SMD-C and the fragment count. A continuation carries ciphertext from its first mData byte, while a whole frame has at least 20 bytes of header ahead of its first ciphertext byte, so L must leave room for the first keystream block of a continuation. A cut changes no byte of the segment before the cut byte.

Cut rule
~~~~~~~~

A cut at stream byte c ends the segment with stream byte c - 1, followed by its mCRC, and the continuation starts at c. The boundaries at which a frame can be cut are these:

- MACsec frame: the 16-byte boundaries of the GHASH input, c = 16k with 16k <= aad_len - 16, and c = aad_len + 16j with j >= 0. The AAD is padded to 16 bytes in GHASH, so aad_len itself is a boundary, and ciphertext block j, with its counter block, starts at aad_len + 16j. The AAD boundary 16k that lies less than 16 bytes below aad_len is left out, so that consecutive boundaries are 16 to 31 bytes apart and no 8-byte word holds two of them.
- Frame without MACsec: c = 16k.

A boundary c is legal for a segment that starts at s only when c - s >= 60 + 64a and total_len + 4 - c >= 64, the ICV and FCS counted in the rest. Together the two rules exclude every cut inside the SecTAG and inside the ICV. A frame with no legal boundary, such as a 64-byte frame at offset 50, is never cut.

Legal boundaries after the first legal boundary of a segment always lie 16 bytes apart. A spacing above 16 occurs only before aad_len, which is at most 78 in a frame with ciphertext (SCI and offset 50), where no boundary is legal yet, and near the end of an integrity-only frame, where the tail rule excludes it.

Cut decisions
~~~~~~~~~~~~~

The cut planner of the scheduler follows each segment word by word. Word n of a segment covers wire bytes 8n - 4 x lane4 to 8n + 7 - 4 x lane4, where lane4 is 1 for a segment that starts in lane 4. The planner gets one advance per word, each with the time T of its word (the time now at which the word is at the pins, the T of "Launch rounding"). The advance of word 0 comes in the cycle after the segment's release, and the later advances follow at the pace of the wire, every cycle at 25 Gb/s and with every valid word at 10 Gb/s.

A boundary c is decided at the advance of the word that holds wire byte 8 + (c - s), and only then. Each word holds at most one legal boundary. For a candidate end x of the segment (exclusive, followed by 4 bytes of mCRC or FCS),

P(x) = ceil((8 + (x - s) + 4 + 12 - (8n - 4 x lane4)) / 4)

is the number of 4-byte positions from the start of word n to the earliest next /S/, and

E(x) = T + P(x) x SPAN + BASE

is its time, with SPAN and BASE the span constants of "Release rules". The planner multiplies a small count by a constant and never divides. The demand is sampled with the advance:

.. list-table:: Decision at a legal boundary c
   :header-rows: 1
   :widths: 34 66

   * - Demand
     - Outcome
   * - Now: an express frame without a launch time that may cut the frame is eligible apart from the wire
     - Cut at c.
   * - Timed, and no demand now
     - Continue when a next legal boundary c' exists and E(c') is no later than the demand time, or when none exists and E(total_len) is no later than it. Otherwise cut at c.
   * - None
     - Continue.

The demand time is the earliest of the /S/ time B of the launch position of the earliest pending launch-time express frame that may cut the frame, the close of the current window of the preemptable frame's class when it has CTRL.QBV set (C x 2^32), and the start of a hold (see "Release rules with preemption"). The cut command follows CUT_DELAY (3) cycles after the deciding advance. A launch-time express frame that asked for the cut keeps its launch position, which lies at or after E(c). An express frame without a launch time starts at the first free start position after the mCRC and gap of the cut segment, as "Release rules" gives it.

Release rules with preemption
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While preemption is active, the rules of "Release rules" apply with these additions:

- An express head is judged as before and is always served ahead of a preemptable frame, whatever their classes. Strict priority applies among the express classes and among the preemptable classes.
- While a preemptable segment is on the wire, an eligible express head that may cut it raises a demand. A launch-time express frame keeps its launch position, so the segment is cut at the latest legal boundary whose E is no later than the express frame's /S/ time. An express frame without a launch time cuts the segment at the first legal boundary decided after it became eligible, and waits at most as "Wait of an express frame" gives.
- A preemptable frame or continuation meets the launch barrier of a pending launch-time express frame when it ends no later than that frame's /S/ position, or when its first legal boundary c has E(c) no later than it. Preemptable frames cannot cut each other, so the barrier of a pending launch-time preemptable frame applies to every frame as before.
- A continuation is released only while no express head is eligible, and it is released open-ended like a first segment. While a frame is suspended no other preemptable frame starts, because the preemptable MAC is busy with it. A launch-time preemptable frame whose position passes meanwhile completes as LATE.
- Verify and respond mPackets are sent between frames, like express frames without a launch time, under the launch barrier. They never cut a preemptable segment, but they can be sent while a preemptable frame is suspended. A preemptable frame in progress is finished even when preemption stops being active.
- For a class with CTRL.QBV set, a preemptable frame can start when its first legal fragment, with its preamble, mCRC and gap, fits in the window of its class, and it is cut at the latest legal boundary whose E is no later than the close. Its continuation waits until the gate of its class is open again, no hold is in force, no express head is eligible, and a legal fragment or the whole rest fits.
- The gate operations Set-And-Hold-MAC and Set-And-Release-MAC of IEEE Std 802.1Q-2022, clause 8.6.8.4, hold and release the preemptable MAC. While a hold is in force no byte of a preemptable frame is on the wire, and the cut before the hold is planned as for an express launch time at the start of the hold. holdAdvance and releaseAdvance are therefore 0 and read so in MM_HOLD_ADVANCE and MM_RELEASE_ADVANCE.
- A shaped preemptable class is charged the wire bytes of each of its segments as it sends them. While its frame is suspended and its queue waits, it gains credit at IDLE_SLOPE, as IEEE Std 802.1Q-2022, clause 8.6.8.2, gives it.

Longest piece that cannot be cut
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A segment that starts at s can be cut when a boundary lies from s + 60 + 64a to total_len - 60, both included. If f is the first boundary at or after s + 60 + 64a, the segment cannot be cut only when total_len - 60 < f, so the piece that cannot be cut, FCS included, is at most f - s + 63 bytes. The longest such piece U is:

.. list-table:: Longest piece that cannot be cut, FCS included, in bytes
   :header-rows: 1
   :widths: 20 20 20 40

   * - a
     - With MACsec
     - Without MACsec
     - Worst frame with MACsec
   * - 0
     - 141
     - 127
     - FRAME_LEN 105, SCI, offset 50 (total_len 137, aad_len 78), sent whole
   * - 1
     - 201
     - 191
     - FRAME_LEN 165, SCI, offset 30 (total_len 197, aad_len 58), sent whole
   * - 2
     - 265
     - 255
     - FRAME_LEN 229, SCI, offset 30
   * - 3
     - 329
     - 319
     - FRAME_LEN 293, SCI, offset 30

Without MACsec, s and f lie on the 16-byte grid, so f - s = 64 + 64a and U = 127 + 64a. With MACsec, the first boundary can lie further out, because the AAD boundary below aad_len is left out and ciphertext boundaries follow aad_len. A frame with ciphertext has aad_len 20, 28, 50, 58, 70 or 78 (8 or 16 bytes of SecTAG, offset 0, 30 or 50). An integrity-only frame has aad_len = total_len - 16 and behaves like a frame without MACsec, because its boundary at aad_len fails the tail rule. At a = 0 the worst case is aad_len 78. Boundary 64 is left out, the first boundary at or after 60 is 78, and f - s = 78 gives 141 bytes. In the frame of the table, boundaries 16, 32 and 48 come before the shortest fragment and boundary 78 leaves a rest of only 63 bytes, so the frame is sent whole. At a = 1 to 3 the first boundary lies in the ciphertext, at most 14 bytes past s + 60 + 64a (aad_len 58), which gives U = 137 + 64a. A continuation starts at a legal boundary, at least 60 bytes into the frame and therefore at or after aad_len in a frame with ciphertext, so its boundaries lie on a 16-byte grid from s and it never gives a longer piece than U.

While preemption is active, a frame of a preemptable class is too long for its class when floor(S_u / 2^32) + M is greater than the class's longest open window, with M the margin of "Release rules" and S_u = P_u x SPAN + BASE, where P_u = ceil((8 + min(total_len + 4, U) + 12) / 4). It then completes as TOO_LONG. A suspended frame is judged by the same rule with the rest total_len + 4 - s of its next continuation in place of total_len + 4. With this rule a greedy cut at a close never leaves a rest that no window holds, so a suspended frame always finishes. When a list change leaves the class of a suspended frame without a window that holds its piece, the frame is abandoned and completes as ABORTED (see "Mode changes and resets").

Wait of an express frame
~~~~~~~~~~~~~~~~~~~~~~~~

An express frame without a launch time that may cut the preemptable segment on the wire waits for it at most as long as the table below gives. The wait is counted from the start position that the express frame would have taken on an idle wire. Each case below counts the wire bytes from an earlier point, the /S/ of the segment, which was released before the express frame became eligible, or the start of the word whose decision the express frame just missed. That word reaches the pins before the position, because the advance of a word comes at most L - 1 cycles ahead of it, and a release decision L + 1 cycles ahead of the SFD word. Three cases bound the wait:

- The express frame becomes eligible just after the release of a segment that can be cut. It waits for the segment's preamble, its first legal fragment (f - s bytes of mData, at most 78 at a = 0 and 74 + 64a at a = 1 to 3 with MACsec, 64 + 64a without), the mCRC, the gap and the lane rounding.
- It becomes eligible just after the decision of a boundary b at which the segment continued. It waits for the rest of the word that holds b (at most 7 bytes, 4 without MACsec), the 16 bytes to the next legal boundary, the mCRC, the gap and the rounding. When b was the last legal boundary, the rest is a piece that cannot be cut, as in the third case.
- It becomes eligible just after the release of a segment that cannot be cut, a whole frame or the rest after a cut. It waits for the preamble, the piece with its FCS (at most U), the gap and the rounding.

The rounding to the next 4-byte position adds up to 3 bytes. The decision latency adds at most CUT_DELAY + 2 = 5 cycles (12.8 ns) to each case: the cut command comes CUT_DELAY cycles after the deciding advance, the express frame is released by a decision that has seen it, and the advances of a segment start only in the cycle after its release. The scheduler also learns the end of a segment that is not cut from its last decision, so the latency applies to the third case as well.

.. list-table:: Wire bytes of the three cases
   :header-rows: 1
   :widths: 28 32 10 10 10 10

   * - Case
     - Bytes
     - a = 0
     - a = 1
     - a = 2
     - a = 3
   * - First legal fragment, MACsec
     - 8 + (f - s) + 4 + 12 + rounding
     - 104
     - 164
     - 228
     - 292
   * - First legal fragment, without MACsec
     - 8 + (64 + 64a) + 4 + 12
     - 88
     - 152
     - 216
     - 280
   * - Next boundary after a decision, MACsec
     - 7 + 16 + 4 + 12 + rounding
     - 40
     - 40
     - 40
     - 40
   * - Next boundary after a decision, without MACsec
     - 4 + 16 + 4 + 12
     - 36
     - 36
     - 36
     - 36
   * - Piece that cannot be cut, MACsec
     - 8 + U + 12 + rounding
     - 164
     - 224
     - 288
     - 352
   * - Piece that cannot be cut, without MACsec
     - 8 + U + 12 + rounding
     - 148
     - 212
     - 276
     - 340

The piece that cannot be cut always gives the longest wait. At the nominal rate a byte takes 0.32 ns at 25 Gb/s and 0.8 ns at 10 Gb/s:

.. list-table:: Longest wait of an express frame without a launch time
   :header-rows: 1
   :widths: 10 15 15 15 15 15 15

   * - a
     - Wire bytes, MACsec
     - 25 Gb/s, ns
     - 10 Gb/s, ns
     - Wire bytes, without MACsec
     - 25 Gb/s, ns
     - 10 Gb/s, ns
   * - 0
     - 164
     - 65.28
     - 144.00
     - 148
     - 60.16
     - 131.20
   * - 1
     - 224
     - 84.48
     - 192.00
     - 212
     - 80.64
     - 182.40
   * - 2
     - 288
     - 104.96
     - 243.20
     - 276
     - 101.12
     - 233.60
   * - 3
     - 352
     - 125.44
     - 294.40
     - 340
     - 121.60
     - 284.80

Each time is the wire bytes times the byte time, plus 12.8 ns of decision latency (for example 164 x 0.32 + 12.8 = 65.28 ns). The bound does not cover an express frame that may not cut the frame (see "Packet numbers within an SC"), nor waits for its own gate or shaper, a higher class, or a verify or respond mPacket.

Packet numbers within an SC
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A preemptable frame gets its PN at the release of its first segment. Express frames of the same SC that cut it, or that are sent while it is suspended, get higher PNs and reach the receiver before its final fragment, so the frames of that SC arrive out of PN order. A receiver that follows IEEE Std 802.1AE-2018, clause 10.6, accepts PNs down to its next PN minus its replay window, and its next PN is one above the highest PN it has accepted. After k express frames have overtaken the preemptable frame, it therefore needs a replay window of at least k + 1 to accept it.

The scheduler counts the express frames of the in-progress frame's SC that are released after its first segment and before its record enters the completion queue. Once the count has reached MM_OVERTAKE_LIMIT, further express frames of that SC may not cut the frame. While it is on the wire they wait for its end, and while it is suspended they are passed over like a class whose shaper holds it, and do not count as an eligible express head for its continuation. The count restarts with every preemptable frame. With the reset value 0, express frames never overtake a preemptable frame of their own SC. A receiver needs a replay window of at least MM_OVERTAKE_LIMIT + 1, so set MM_OVERTAKE_LIMIT to the partner's replay window minus one, or 0 for a window of 0 or 1. Classes that use separate SCs for express and preemptable traffic are never reordered within an SC.

State of a suspended frame
~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame is in progress from the release of its first segment until its record enters the completion queue, and suspended between a cut and the release of its next continuation. Each unit keeps the state of the one frame in progress:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Unit
     - State
   * - Page store (``ul_txbuf``)
     - The read cursor, page and byte of the cut.
   * - SecY (``ul_secy_tx``)
     - The SA, AN, PN and SecTAG form, and the count of blocks sent.
   * - AES-GCM engine (``ul_gcm``)
     - The third transmit context (H, H squared and E(J0)) and the saved GHASH accumulator.
   * - Transmit MAC (``ul_txmac``)
     - The running CRC of the mData sent, the frame index and the fragment count.

The PN is allocated once, for the first segment. The SecTAG is in the first segment, and the ICV and the FCS of the whole frame only in the final fragment. MM_STATUS.TX_SUSPENDED reads 1, and a key install into the key slot of the frame is refused like an install into a slot whose SA is in use (see "Requests that meet"), from the cycle after the first segment's release selects the SA until the final segment has left the SecY. A guard that starts only at the first cut lets an install land between the key read of the first segment and the cut, and the continuation would then load the new key.

A continuation starts its context again with a normal start on the same slot, suite, SCI and PN, and takes H and H squared from the store as every start does. Its GHASH starts from the saved accumulator, and its keystream continues with the counter block of its first ciphertext block. The last GHASH block of a non-final segment saves the accumulator, and express frames that run before the continuation use the other two contexts and leave the saved value alone. E(J0) and the length block are computed once, in the final segment. Every cut lies on a 16-byte boundary of the GHASH input, which is also a keystream block boundary, so a cut costs the engine no extra AES block and no extra multiply. Each frame takes the lowest context that is neither that of the previous segment's frame nor that of the suspended frame, and a continuation keeps the context of its frame. Without a suspended frame, frames therefore alternate between contexts 0 and 1.

Timestamps and completion order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TX timestamp of a preemptable frame is the SFD time of its initial fragment (or of the whole frame), taken from the word that carries SMD-S in the same way as "Byte time and SFD time" takes it from the SFD. A launch-time preemptable frame is placed by that time. Continuations, verify and respond mPackets produce no timestamp.

The completion of the frame in progress waits in a side record, not in the in-order completion queue, so express completions go on while the frame is suspended. The side record holds one of the 16 entries of the completion queue from the release of the frame's first segment, so it always finds room. It takes its place in the queue in the cycle in which the scheduler learns that the final segment ends without a cut (``seg_end`` of the cut planner), or when the frame is abandoned. Every other record takes its place at its decision, as before. A marked timestamp (from an SMD-S word) belongs to the oldest preemptable record that still waits for a timestamp, in the completion queue first and then in the side record. The record of a whole preemptable frame can enter the queue before its timestamp arrives, and a continuation can be released within L cycles of its initial fragment, so the timestamp cannot simply go to the side record. The records of one ring keep their ring order, because a class is either express or preemptable and only one preemptable frame is in progress. Across rings, the record of a preemptable frame follows its final segment, so it comes after the records of the express frames that overtook it.

A preemptable frame is counted by the transmit SecY, SC, SA and MAC counters once, at the release of its first segment, with the counts of the whole frame. Each continuation counts in MACMergeFragCountTx.

Mode changes and resets
~~~~~~~~~~~~~~~~~~~~~~~

Changes of MM_CTRL.ENABLE, MM_CLASS_MAP and MM_CTRL.ADD_FRAG_SIZE, and a change of MM_STATUS.ACTIVE, take effect at the first start position at which no preemptable frame is in progress. The frame in progress is finished with the settings it started with. Frames that are queued in a class whose map bit changes are sent under the new map from that position on, in ring order.

A TX soft reset abandons the suspended frame. The reset stops releases, so the frame is never resumed, and a frame whose segment is cut while the reset waits for the wire is abandoned in the same way. Its record enters the completion queue with STATUS ABORTED (7), its SC, AN and PN, and the SFD time of its initial fragment, and it is then handled like every record at a TX soft reset (see "Resets"). Its PN stays used. The receiver sees an assembly error, because the frame's final fragment never comes, and discards the frame. A segment that is on the wire when the reset starts ends as its cut decisions give, with its mCRC or FCS, and the frame index returns to 0 at the clear. Because the index restarts, the first fragments of the next preemptable frame carry the same SMD-S and SMD-C as those of the abandoned frame, and only the mCRC tells them apart. The receiver therefore checks the mCRC or FCS of every fragment, and a lost initial fragment of the next frame is found as an assembly error instead of joining two frames. The receiver keeps no reassembly timeout, so the abandoned frame is discarded and counted when the next preemptable mPacket arrives.

A frame that is abandoned after a list change completes in the same way, with STATUS ABORTED, and the next preemptable frame can start after its record has entered the queue.

A clock step or set waits only for the segment on the wire, gap included, and not for a suspended frame. The continuation is judged against the new time.

Verify process
~~~~~~~~~~~~~~

Verification follows the verify process of IEEE Std 802.3, clause 99. While MM_CTRL.ENABLE is 1 and VERIFY_DISABLE is 0, the block sends a verify mPacket and waits MM_VERIFY_TIME milliseconds for a respond mPacket from the partner. VERIFY_STATUS reads VERIFYING from the first verify mPacket on. A respond ends verification with VERIFY_STATUS SUCCEEDED, and preemption becomes active. After three verify mPackets without a respond, VERIFY_STATUS becomes FAILED, IRQ_SYS_CAUSE[7] is set and preemption stays inactive. A verify mPacket from the partner is answered with a respond mPacket. VERIFY_STATUS reads DISABLED while VERIFY_DISABLE is 1, also while ENABLE is 0, and INITIAL while both are 0, and setting ENABLE with VERIFY_DISABLE 0 starts a new verification at its first attempt. A respond ends verification whichever of the three verify mPackets it answers, and a respond outside VERIFYING is ignored. A TX soft reset leaves verification as it is.

Verification
------------

Coverage
~~~~~~~~

``make coverage`` runs every test of ``dv/tests/regress`` on one Verilator build of each testbench with line, branch and user coverage, merges the data files of all tests and reports lines and branches per unit of ``rtl/``. The bound checkers in ``rtl/*/chk`` and the memory models in ``rtl/lib/macros`` are not counted. The target fails when lines or branches in total fall below 90%, when a test fails or does not run, when a data file is missing or has a line that cannot be read, and when a cover point of ``dv/coverage/cover_points.txt`` has a bin with no hits or is absent from the data. A test in ``dv/known_failing.list``, or in ``dv/known_failing_verilator.list`` for a failure seen only on Verilator, is run and reported but does not fail the target.

A line or branch is excluded only when no input can reach it. Each exclusion is a line of ``dv/coverage/exclusions.txt`` with the file, the line or range and the reason, and the report prints how many lines and branches the exclusions took out.

Proofs
~~~~~~

``make formal`` runs each proof under its own time limit. A proof passes only when SymbiYosys ends it with ``DONE (PASS, rc=0)``. An undecided result, an error or a time-out fails the target. Every property is also asserted under simulation by a bound checker.

.. list-table::
   :header-rows: 1
   :widths: 26 22 14 38

   * - Property
     - Job
     - Depth
     - Bound checker
   * - The S-box equals its reference for all 256 inputs
     - ``dv/formal/gcm/gcm_sbox.sby``
     - 1 (BMC)
     - ``ul_aes_stage_chk`` (``a_sbox``), on every byte of every AES stage
   * - The 16-bit Karatsuba split equals the shift-and-XOR product for every operand pair
     - ``dv/formal/gcm/gcm_kara16.sby``
     - 1 (BMC)
     - ``ul_gf128_mul_chk`` (``a_product``), which checks the whole 128-bit product that the split builds
   * - PN recovery and the replay decision for every next PN up to 2^64, window and 32-bit lower PN
     - ``dv/formal/secy_rx/pn.sby``
     - 20 (k-induction)
     - ``ul_secy_rx_pn_chk``, at every commit
   * - The gate check passes a frame exactly under the rule of "Release rules", and no closed nanosecond lies in the span from B to E of a frame that passes, for every engine report that keeps its promise. The proof takes class 0, which stands for every class because the check is one loop body over the classes
     - ``dv/formal/gate/gate.sby`` (25 Gb/s, increment free in every cycle) and ``dv/formal/gate/gate_10g.sby`` (10 Gb/s, every word phase, one increment held through the run)
     - 14 and 16 (k-induction)
     - ``ul_txsched_chk``, on every Qbv release: ``a_gate_release`` (the span in the window), ``a_gate_opening`` (the opening no later than B) and ``a_gate_lead`` (the lead time that the report belongs to, at most 29 ns after the slot time T, and more than 17 ns after it unless a forward slew runs)
