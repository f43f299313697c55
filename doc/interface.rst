Interface specification
=======================

Ephraim-DMC (``eph_dmc``) is a capture-memory controller for one 32-bit
DDR5-4800 subchannel. Eight probe streams are merged by timestamp into a
circular trace buffer in DRAM, and a host reads the buffer over AXI4 while
capture runs. Firmware controls the block through APB registers. The DRAM side
ends at a DFI-style interface with four command slots per controller cycle.

Everything in this document is seen at the ports of ``eph_dmc`` and is what
the reference model and the tests check. Where two requests can meet on one
address or resource, the outcome is stated, or the order is stated to be free.

Clock, reset and conventions
----------------------------

The block has one clock, ``clk`` (600 MHz, 1.667 ns), which is a quarter of
the 2,400 MHz DRAM clock. Streams, AXI and APB are synchronous to ``clk``.
A controller cycle is one ``clk`` period. A DRAM clock is a quarter of it.

All timing values in this document and in the registers are in DRAM clocks
unless they are given in cycles. Byte addresses are 33 bits wide (8 GiB),
and 34 bits (16 GiB) on the two-rank build. A burst address is a byte
address divided by 64, and a line is the 64 bytes (512 bits) of one BL16
burst. Bit and byte order is little-endian throughout.

Top-level ports
---------------

Compile-time sizes come from ``CFG`` (``eph_cfg_t``). The values below are
those of ``EphCfgDefault``.

.. list-table:: Clock, reset, interrupt and streams
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - controller clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released through a synchronizer
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``stream_valid``
     - in
     - 8
     - stream ``n`` presents a record in this cycle
   * - ``stream_record``
     - in
     - 8 x 256
     - record (``eph_record_t``), sampled when valid
   * - ``stream_heartbeat``
     - in
     - 8 x 64
     - per-cycle promise that no later record of the stream has a lower
       timestamp, sampled every cycle

.. list-table:: AXI4 subordinate (256-bit data, 4-bit ID)
   :header-rows: 1
   :widths: 30 6 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_axi_aw{valid,ready}``
     - in/out
     - 1
     - write address handshake
   * - ``s_axi_aw{id,addr,len,size,burst}``
     - in
     - 4, 33, 8, 3, 2
     - write burst attributes, with a 34-bit address on the two-rank build
   * - ``s_axi_w{valid,ready}``
     - in/out
     - 1
     - write data handshake
   * - ``s_axi_w{data,strb,last}``
     - in
     - 256, 32, 1
     - write beat
   * - ``s_axi_b{valid,ready}``
     - out/in
     - 1
     - write response handshake
   * - ``s_axi_b{id,resp}``
     - out
     - 4, 2
     - write response
   * - ``s_axi_ar{valid,ready}``
     - in/out
     - 1
     - read address handshake
   * - ``s_axi_ar{id,addr,len,size,burst}``
     - in
     - 4, 33, 8, 3, 2
     - read burst attributes, with a 34-bit address on the two-rank build
   * - ``s_axi_r{valid,ready}``
     - out/in
     - 1
     - read data handshake
   * - ``s_axi_r{id,data,resp,last}``
     - out
     - 4, 256, 2, 1
     - read beat

.. list-table:: APB
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB control
   * - ``apb_paddr``
     - in
     - 12
     - byte offset of a 32-bit register, PSLVERR when bits [1:0] are not 0
   * - ``apb_pwdata``, ``apb_prdata``
     - in/out
     - 32
     - write and read data
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1
     - completion and error

.. list-table:: DFI, four phases per cycle, phase 0 earliest
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``dfi_cmd``
     - out
     - 4 x 4
     - decoded command per slot (``eph_cmd_e``)
   * - ``dfi_cs`` (two-rank build)
     - out
     - 4 x 2
     - chip selects per slot, bit ``r`` high selects rank ``r``, both low
       with NOP
   * - ``dfi_bg``, ``dfi_bank``
     - out
     - 4 x 3, 4 x 2
     - bank group and bank per slot
   * - ``dfi_addr``
     - out
     - 4 x 18
     - row, column, MR address and operand, or MPC opcode
   * - ``dfi_wrdata_en``
     - out
     - 4
     - write data phase enable
   * - ``dfi_wrdata_cs`` (two-rank build)
     - out
     - 4 x 2
     - rank of the write data phase, one bit high with the enable, both
       low without it
   * - ``dfi_wrdata``
     - out
     - 4 x 64
     - two 32-bit beats per phase
   * - ``dfi_wrdata_mask``
     - out
     - 4 x 8
     - byte mask, 1 means the byte is not written
   * - ``dfi_rddata_en``
     - out
     - 4
     - read data phase enable
   * - ``dfi_rddata_cs`` (two-rank build)
     - out
     - 4 x 2
     - rank of the read data phase, one bit high with the enable, both low
       without it
   * - ``dfi_rddata_valid``
     - in
     - 4
     - read data phase valid
   * - ``dfi_rddata``
     - in
     - 4 x 64
     - two 32-bit beats per phase
   * - ``dfi_ctrlupd_req``, ``dfi_ctrlupd_ack``
     - out, in
     - 1
     - controller-initiated update
   * - ``dfi_phyupd_req``, ``dfi_phyupd_ack``
     - in, out
     - 1
     - PHY-initiated update
   * - ``dfi_init_start``, ``dfi_init_complete``
     - out, in
     - 1
     - PHY initialization

Streams
~~~~~~~

A stream has no ready. A record presented with ``stream_valid`` high is taken
in that cycle or dropped and counted (see `Capture`_). The heartbeat is
sampled every cycle whether or not a record is valid. A heartbeat lower than
the stream's previous one is ignored. A record whose timestamp is lower than
the stream's last record that passed this check, or lower than a heartbeat
sampled in an earlier cycle, is an order error: it is dropped,
``ORDER_ERRORS`` counts it, its bit in ``ORDER_STREAMS`` is set and
``IRQ_ORDER_ERROR`` is raised. Records are checked only while capture is
enabled, and one presented at any other time is discarded without a check.
The last record that passed is kept across ARM.

The all-ones timestamp (2^64 - 1) is reserved. A record that carries it is an
order error and is handled as above. A heartbeat of all ones is allowed and
says that the stream has ended, so any later record of that stream is an
order error. The reservation lets a stream's bound pass every record of the
other streams.

APB
~~~

Every access has zero wait states, so ``apb_pready`` is high in every access
phase (``psel`` and ``penable`` high). ``apb_prdata`` and ``apb_pslverr`` are
valid in the access phase. A write takes effect on the clock edge that ends
the access phase. A read returns the register value from before that edge.

AXI handshakes
~~~~~~~~~~~~~~

Every channel follows the AXI4 valid and ready rules. The port accepts up to
16 write bursts that have not had their B, and up to 32 read bursts that have
not returned their last R beat. ``s_axi_awready`` and ``s_axi_arready`` are
low while these limits are reached. W beats are accepted only for write bursts
whose AW has been accepted, in AW order, so ``s_axi_wready`` can be low while
no AW is pending. ``s_axi_rvalid`` and ``s_axi_bvalid`` stay high with their
payload unchanged until the handshake. Ready signals may depend on valid
signals of the same cycle.

DFI commands
------------

Slot ``p`` of controller cycle ``c`` is DRAM clock ``4c + p``. The command
outputs come straight from flops. Every slot carries one ``eph_cmd_e`` code,
NOP when idle.

.. list-table:: Command fields
   :header-rows: 1
   :widths: 16 84

   * - Command
     - Fields
   * - ACT
     - ``dfi_bg``, ``dfi_bank``, row in ``dfi_addr[15:0]``
   * - RD, WR
     - ``dfi_bg``, ``dfi_bank``, column ``{b[8:3], 4'b0}`` in
       ``dfi_addr[9:0]``, where ``b`` is the burst address
   * - PRE
     - ``dfi_bg``, ``dfi_bank``
   * - PREab, REFab
     - ``dfi_bg`` and ``dfi_bank`` zero
   * - REFsb
     - bank index on ``dfi_bank``, ``dfi_bg`` zero
   * - MRW
     - MR address in ``dfi_addr[15:8]``, operand in ``dfi_addr[7:0]``
   * - MRR
     - MR address in ``dfi_addr[15:8]``
   * - MPC
     - opcode in ``dfi_addr[7:0]``
   * - PDE, PDX, SRE, SRX
     - no fields

ACT, RD, WR, MRR and MRW take two CA clocks, so the slot after each of them
carries NOP. After slot 3 this is slot 0 of the next cycle. At most one column
command (RD or WR) and one row command (ACT, PRE, PREab, REFab, REFsb) are
issued in one cycle, and they take different slots.

Write data
~~~~~~~~~~

A WR in slot ``s`` of cycle ``c`` puts its data on DRAM clocks
``t = 4c + s + tCWL + k`` for ``k = 0..7``. In cycle ``t / 4`` (integer
division), phase ``t % 4`` carries:

* ``dfi_wrdata_en[t % 4] = 1``,
* ``dfi_wrdata[t % 4] =`` line bits ``[64k+63:64k]``, with beat ``2k`` in the
  low 32 bits and beat ``2k+1`` in the high 32 bits,
* ``dfi_wrdata_mask[t % 4][j] = 1`` when byte ``8k + j`` of the line is not
  written.

A burst therefore spans two or three cycles. Phases without write data have
the enable low, and their data and mask are don't-care.

Read data
~~~~~~~~~

A RD in slot ``s`` of cycle ``c`` raises ``dfi_rddata_en`` on DRAM clocks
``4c + s + tCL + k`` for ``k = 0..7``, in the same cycle and phase arithmetic
as write data. The PHY returns ``dfi_rddata_valid`` and ``dfi_rddata`` a fixed
number of DRAM clocks later on the matching phases. The testbench PHY uses 8,
as a parameter of its own. The controller relies only on order: the ``n``-th
valid phase since reset carries bits ``[64k+63:64k]`` of a burst with
``k = n mod 8``, and bursts come back in RD issue order.

Timing set and latency
~~~~~~~~~~~~~~~~~~~~~~

The reset timing set (``EphTimingDdr5_4800``) is DDR5-4800B (40-39-39) in
fine-granularity refresh (FGR) mode for a 16 Gb x8 device at 0.4167 ns.

.. list-table:: Reset timing set, DRAM clocks
   :header-rows: 1

   * - tCL
     - tCWL
     - tRCD
     - tRP
     - tRAS
     - tRC
     - tRRD_S
     - tRRD_L
     - tCCD_S
     - tCCD_L
     - tCCD_L_WR
     - tFAW
   * - 40
     - 38
     - 39
     - 39
     - 77
     - 116
     - 8
     - 12
     - 8
     - 12
     - 48
     - 32

.. list-table::
   :header-rows: 1

   * - tWR
     - tWTR_S
     - tWTR_L
     - tRTP
     - tRFC
     - tRFCsb
     - tREFI
     - tREFSBRD
     - tXP
     - tXS
     - FGR
   * - 72
     - 6
     - 24
     - 18
     - 384
     - 312
     - 4680
     - 72
     - 18
     - 732
     - 1

In FGR mode tRFC is the REFab time (tRFC2) and tREFI is the FGR interval. In
normal mode the same device needs tRFC 708 and tREFI 9360, and REFsb is not
allowed. tXS covers a normal-mode refresh that the device may still be running
when SRX arrives, so it is tRFC1 + 10 ns in either mode. This is the
definition in the self-refresh rows of Table 159 (Electrical Characteristics
and AC Timing Parameters) of Micron's Automotive DDR4 SDRAM data sheet. The
self-refresh timing table of a DDR5 data sheet was not available to check it
against. Should the DDR5 minimum be tRFC1 alone, 732 clocks is 24 clocks
longer than needed, which is safe.

The controller derives these spacings:

.. list-table:: Derived spacings
   :header-rows: 1
   :widths: 40 60

   * - From, to
     - Spacing
   * - RD to WR, any bank
     - tCL - tCWL + 10
   * - WR to RD, same bank group
     - tCWL + 8 + tWTR_L
   * - WR to RD, other bank group
     - tCWL + 8 + tWTR_S
   * - WR to PRE, same bank
     - tCWL + 8 + tWR
   * - RD to PRE, same bank
     - tRTP
   * - WR to WR, same bank group
     - tCCD_L_WR
   * - PRE or PREab to PRE or PREab, same rank
     - 2 (tPPD)
   * - REFsb
     - counts as an ACT for tRRD and tFAW

tPPD is fixed at 2 clocks and is not a field of the timing set. The block
issues no PREsb.

Every command is placed in the earliest legal slot, so no constraint is
rounded up to a controller cycle. With the reset set, an isolated read hit
measures exactly 40 DRAM clocks (tCL) from the RD slot to the first
``dfi_rddata_en`` phase, and an isolated read conflict exactly 118
(tRP + tRCD + tCL) from the PRE slot, whichever slot the first command takes.
That is 16.7 ns and 49.2 ns. The reference figure of 48.7 ns for the conflict
("FR-FCFS Explained", section "The problem a scheduler solves") uses the
unrounded 16 ns for tRCD and tRP.

Records and loss markers
------------------------

A record (``eph_record_t``) is 32 bytes and is stored bit for bit as it
arrived.

.. list-table:: Record
   :header-rows: 1
   :widths: 16 14 70

   * - Bytes
     - Field
     - Meaning
   * - 0 to 7
     - ``ts``
     - timestamp, from the analyzer's shared 64-bit timebase
   * - 8 to 9
     - ``source``
     - probe source, 0xFFFF reserved for loss markers
   * - 10 to 11
     - ``flags``
     - bit 0 is the trigger flag, the other bits belong to the probe
   * - 12 to 31
     - ``payload``
     - 160 bits

A loss marker is a record written by the block in place of the records a
stream dropped on overflow. Its source is 0xFFFF, its timestamp is the first
dropped timestamp, its flags bit 0 is the OR of flags bit 0 of every record
dropped in the episode, and its other flag bits are 0. Its payload is
``eph_loss_payload_t``:

.. list-table:: Loss marker payload
   :header-rows: 1
   :widths: 20 20 60

   * - Payload bits
     - Field
     - Meaning
   * - 63:0
     - ``first_ts``
     - timestamp of the first dropped record
   * - 127:64
     - ``last_ts``
     - timestamp of the last dropped record
   * - 151:128
     - ``count``
     - records dropped, saturating at 2^24 - 1
   * - 157:152
     - ``stream``
     - stream index
   * - 159:158
     - reserved
     - 0

Capture
-------

Ingress and loss
~~~~~~~~~~~~~~~~

Each stream has a 64-record FIFO. While capture is enabled, a valid record
that passes the order check enters its FIFO. When the FIFO is full, the
record is dropped and a loss episode starts. Every record that arrives during
the episode is dropped into it, even if slots free up, and the episode lasts
until the FIFO has 8 free slots. The marker for the episode is then written
into the FIFO, and a record arriving in that same cycle is kept in a
one-record holding register and enters the FIFO behind the marker. So a
stream's stored sequence is its accepted records in arrival order with one
marker in place of each episode. Dropped records are counted in
``LOSS_STREAM(n)`` and ``LOSS_TOTAL``, and they set ``STATE.LOSS`` and
``IRQ_LOSS``, with the delays given in `Status timing`_.

A marker is ordered by its timestamp like any record. While a marker is
pending, the stream's merge bound is held at the first dropped timestamp.
An episode still open when capture stops gets no marker, and its drops are
counted in ``LOSS_STREAM(n)`` and ``LOSS_TOTAL`` like any others.

Records are discarded uncounted while capture is not enabled. Capture is
enabled from the cycle after an accepted ARM until capture stops.

Merge order
~~~~~~~~~~~

The stored record sequence is the stable sort of the stored records of all
streams by (timestamp, stream index). A record leaves the merger only once
every other stream's head or heartbeat is at least as large, so a record is
held until all streams' heartbeats have passed it. The merger tolerates up to
512 cycles of skew between streams within the buffering budget stated in the
architecture document.

Buffer layout
~~~~~~~~~~~~~

The trace buffer is ``size`` bursts from burst address ``base``. Record
``i``, counted from 0 at ARM, is stored at byte address

.. code-block:: text

   64 * base + (32 * i) mod (64 * size)

Records ``2j`` and ``2j+1`` share one burst, the even one in bytes 0 to 31.
A final odd record at stop is written as a half burst with only its 32 bytes
enabled.

Capture states
~~~~~~~~~~~~~~

.. list-table:: Capture states (``STATE[2:0]``)
   :header-rows: 1
   :widths: 16 10 74

   * - State
     - Code
     - Meaning
   * - Idle
     - 0
     - after reset, nothing captured
   * - Armed
     - 1
     - capturing, no trigger record yet
   * - Triggered
     - 2
     - trigger record stored, storing the post-trigger records
   * - Stopping
     - 3
     - capture stopped, capture writes still in flight
   * - Done
     - 4
     - every capture write has left the DFI

An accepted ARM moves Idle or Done to Armed. The trigger record moves Armed
to Triggered. Capture stops when exactly ``post_count`` records have been
stored after the trigger record, and the state moves to Stopping, then to
Done when the last capture write's data has left the DFI. DISARM in Armed or
Triggered stops capture in the same way and also ends in Done.
``IRQ_TRIGGER`` is raised by the trigger and ``IRQ_CAPTURE_DONE`` by the entry
to Done, with the delays given in `Status timing`_.

ARM
~~~

ARM is accepted only when all of these hold:

* the capture state is Idle or Done and init is not running,
* LOAD_TIMING has been applied (``STATE.TIMING_LOADED``),
* init is done (``STATE.INIT_DONE``),
* no capture write of the previous capture is in flight,
* ``pre_count + 1 + post_count <= 2 * size``.

An accepted ARM flushes the stream FIFOs, the holding registers, pending loss
episodes and the records inside the merger. Heartbeat bounds are kept. A
capture contains exactly the records that arrive at the ports from the
second cycle after the ARM write's access phase, because the capture enable
passes the command register and one stage more. Records presented in the
cycle between are not captured and not counted as lost. ARM also clears the record count, the committed
and oldest pointers, ``STATE.LOSS``, ``STATE.TRIGGER_SEEN`` and the trigger
address.

Trigger
~~~~~~~

The trigger record is the first record with index at least ``pre_count``
whose flags bit 0 is set. A loss marker with flags bit 0 set triggers like any
record. After an accepted FORCE_TRIGGER, the trigger record is the first
record with index at least ``pre_count`` that the trace buffer stores after
the command, if no flagged record comes first. That record may have arrived
at its port before the command, because the merger holds records.
FORCE_TRIGGER is refused unless the state is Armed. A flag on a record with
index below ``pre_count`` is stored and ignored for triggering.

Pointers
~~~~~~~~

Pointers are 33-bit byte addresses of records, computed from the layout
above.

.. list-table:: Capture pointers
   :header-rows: 1
   :widths: 18 82

   * - Pointer
     - Value
   * - trigger
     - address of the trigger record, valid when ``STATE.TRIGGER_SEEN``
   * - record count
     - ``H``, the number of records handed to the write queue since ARM. A
       record that waits for its partner is not counted until its pair, or
       the half burst written at stop, is handed on.
   * - oldest
     - address of record ``max(0, H - 2 * size)``
   * - commit
     - address of record ``C``, where ``C`` counts the records in the longest
       prefix of capture bursts whose last write data phase has left the DFI

Capture writes complete out of order, so ``C`` can lag ``H`` while one old
burst waits. Capture hands a burst to the write queue only while it is fewer
than 256 bursts ahead of the committed burst. After capture stops and every
capture write has completed, commit equals the address of record ``H``.
Records between oldest and commit can be read by the host and contain exactly
what was captured.

The committed pointer passes at most one burst a cycle. Burst ``k`` is
passed in cycle ``s(k) = max(d(k), s(k-1) + 1)``, where ``d(k)`` is the
cycle of its last write data phase on the DFI. A COMMIT_LO read whose access
phase is in cycle ``A`` returns the pointer past every burst with
``s(k) <= A - 4``. A read therefore never covers a burst whose last data
phase was in cycle ``A - 3`` or later, the previous cycle included.

Host port
---------

Address map
~~~~~~~~~~~

The burst address ``b`` is byte address ``[32:6]``.

.. list-table:: Address decode
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Bits of ``b``
     - Note
   * - bank group
     - ``b[2:0]``
     - XOR hashed
   * - column
     - ``b[8:3]``
     - 64 bursts per 4 KiB row
   * - bank
     - ``b[10:9]``
     - XOR hashed
   * - row
     - ``b[26:11]``
     - 16 bits

Then bank group bit ``i`` is XORed with ``parity(row & HASH_BGi)`` and bank
bit ``i`` with ``parity(row & HASH_BAi)``. The bank id is ``{bank, bg}``, so
the eight banks of bank index ``k`` are ids ``8k`` to ``8k+7``. The masks
reset to zero. Consecutive bursts rotate over the eight bank groups.

Bursts and chunks
~~~~~~~~~~~~~~~~~

INCR and WRAP bursts with ``AxSIZE = 5`` (32 bytes a beat) are served. Beat
addresses follow AXI. A burst is split into chunks in beat order. A chunk is
a run of consecutive beats within one line, so it is a full line or, at an
odd 32-byte start or end and at the wrap point of a WRAP burst, half a line.
A write chunk's byte mask comes from WSTRB. A write chunk is full when all 64
bytes are enabled, and partial otherwise. Chunks of a burst enter the queues
in order, and bursts in acceptance order.

Bursts that cross a 4 KiB boundary are outside AXI, but they are served like
any other burst.

Error responses
~~~~~~~~~~~~~~~

.. list-table:: AXI errors
   :header-rows: 1
   :widths: 64 16

   * - Case
     - Response
   * - AxBURST FIXED
     - SLVERR
   * - AxSIZE other than 5
     - SLVERR
   * - WRAP with AxLEN other than 1, 3, 7 or 15
     - SLVERR
   * - WRAP whose start is not a multiple of 32 bytes
     - SLVERR
   * - any request accepted while ``STATE.INIT_DONE`` is low
     - SLVERR
   * - last byte of the burst beyond byte 2^33 - 1, or on the two-rank
       build beyond byte 2^33 x ``ranks`` - 1
     - DECERR

The first matching row of the table gives the response. An error burst makes
no DRAM access. All its W beats are accepted and one B carries the response.
An error read returns ``AxLEN + 1`` beats with that response and zero data.
Error responses keep the order rules below.

Ordering
~~~~~~~~

R data returns in AR acceptance order across all IDs, and B in AW acceptance
order across all IDs. This is a legal subset of AXI ordering and includes
same-ID order. B is sent once the burst's last chunk has entered the write
queue. R beats of one burst are not interleaved with another burst.

.. list-table:: Requests meeting on one address or resource
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - host read after a write's B
     - the read returns that write's bytes or a later write's. A read whose
       AR is accepted after the B of a write to its bytes never returns
       older data.
   * - host read and a queued write to its line
     - if the youngest unissued write to the line has a full mask, the read
       is served from the write data buffer. If it is partial, the read waits
       for that one write to issue and then reads DRAM. A later write to the
       line does not extend the wait.
   * - read and write outstanding together on one address
     - the order is free. Each byte of the read holds its value from before
       or after the write.
   * - two writes to one line
     - DRAM receives them in write queue insert order, which for two AXI
       writes is AW order. Bytes of the later write win where both wrote.
   * - capture write and host write to one line
     - insert order decides, as for two writes. When both sources wait to
       insert in one cycle they alternate, so neither waits more than one
       insert.
   * - same-ID requests
     - kept in order by the global order above.
   * - refresh and a column command on one bank
     - the column command issues and the refresh's PRE, PREab or REF waits.
       No ACT goes to a bank whose refresh has been requested.
   * - host request and power-down or self-refresh
     - the request is accepted and queued, the bus leaves the power state,
       and the request issues after tXP or tXS. See `Power-down and
       self-refresh`_ for its latency bound.
   * - ARM with capture writes in flight
     - refused with ``EPH_ERR_LOCKED``. ARM is accepted once they have left
       the DFI.
   * - trigger flag on a dropped record
     - the loss marker of the episode carries it in flags bit 0, and the
       marker can be the trigger record.
   * - host writes into the trace buffer during capture
     - allowed and ordered with capture writes by insert order. The stored
       image is then no longer the captured records.

Two cases at the queue boundary are defined so that the outcome above holds
in every cycle. A read looked up in the same cycle as the WR of the write it
matches treats that write as issued, so the read is not left waiting on it.
A write queue entry pinned by one or more forwarding reads is freed only
after every copy from it has been made.

A read chunk is looked up in the write queue when it takes its slot in the
return buffer. The buffer holds 32 chunks, taken in AR order, and a slot is
freed as its chunk's last beat enters the R output stage, which holds 3
beats. While the buffer has room, the lookup follows the AR handshake within
a few cycles. Once it is full, the chunk waits for R beats of earlier bursts
to be accepted, and the lookup then sees the write queue of that cycle. A
write that has issued in the meantime is no longer a match, so the read
returns its data from DRAM, and a write accepted after the read's AR can be
forwarded to it. Both outcomes keep the rules above.

Registers
---------

Registers are 32 bits at the offsets of ``sw/include/eph_dmc_regs.h``.
Access types are RO read-only (a write completes with PSLVERR), RW
read-write, WO write-only (reads return 0), W1C write one to clear, and staging (read-write
while unlocked).

Registers, fields and commands marked "ECC build" exist only on the build
with sideband ECC (``CFG.ecc`` = 1). On the 32-bit build their offsets are
unmapped, CMD has no FILL bit, and IRQ_STATUS and IRQ_ENABLE bits [8:6] read
0 and ignore writes.

Registers and fields marked "two-rank build" exist only with ``CFG.ranks``
= 2. On the one-rank builds their offsets are unmapped, every address field
keeps its one-rank width, and INIT_TABLE word 0 bits [13:12] read 0 and
ignore writes.

An access completes with PSLVERR in exactly these cases, and then changes
nothing except CMD_ERROR where stated:

* an unmapped or unaligned offset, read or write (a read returns 0),
* a write to a read-only register,
* a write to a staging register or the init table while they are locked,
* a word-0 write of an init table entry whose command is RD, WR or REFsb,
* on the two-rank build, a word-0 write of an init table entry whose rank
  field is 3, or is 2 (both ranks) with the command ACT, PRE or MRR,
* a refused CMD write (CMD_ERROR is written).

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 12 52

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x45504831
     - ``"EPH1"``
   * - 0x004
     - CMD
     - WO
     - 0
     - one command bit: LOAD_TIMING [0], RUN_INIT [1], ARM [2], DISARM [3],
       FORCE_TRIGGER [4], FILL [5] (ECC build)
   * - 0x008
     - STATE
     - RO
     - 0
     - capture state [2:0], INIT_DONE [3], INIT_BUSY [4], TIMING_LOADED [5],
       LOSS [6], ORDER_ERROR [7], WRITES_BUSY [8], PHY_READY [9],
       TRIGGER_SEEN [10], POWER [12:11]
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - TRIGGER [0], CAPTURE_DONE [1], LOSS [2], ORDER_ERROR [3],
       INIT_DONE [4], UPDATE_TIMEOUT [5], and on the ECC build
       ECC_UNCORRECTABLE [6], ECC_CORRECTED [7], FILL_DONE [8]
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x014
     - CMD_ERROR
     - RO
     - 0
     - code of the last refused command [3:0]
   * - 0x018
     - COUNTER_CLEAR
     - WO
     - 0
     - any write clears every counter
   * - 0x01C
     - ECC_CTRL (ECC build)
     - RW
     - 0x00000001
     - check_enable [0], scrub_enable [1], ce_threshold [31:16]
   * - 0x020
     - ECC_INJECT_DATA (ECC build)
     - RW
     - 0
     - data bits to invert [31:0]
   * - 0x024
     - ECC_INJECT (ECC build)
     - RW
     - 0
     - check bits to invert [7:0], beat [11:8], arm [16]
   * - 0x028
     - ECC_LOG_CLEAR (ECC build)
     - WO
     - 0
     - clear the correctable log [0], the uncorrectable log [1]

``STATE`` bits: INIT_DONE is set when the init table has been played for
the first time and stays set until reset. INIT_BUSY is high while init is
running, as defined with the command refusals below. LOSS is set
by any dropped record and ORDER_ERROR by any order error, both until the next
ARM. WRITES_BUSY is high while the capture state is Stopping, while a capture
or host write is in the write queue or its data has not left the DFI, and on
the ECC build also while a fill write or a scrub write-back is. PHY_READY
mirrors ``dfi_init_complete``. TRIGGER_SEEN is set with the trigger record
until the next ARM. POWER is 0 while the bus is active, 1 in power-down, 2 in
self-refresh, and 3 while it enters or leaves either state.

An interrupt status bit is set by its event and cleared by writing 1. The
cycles in which an event is seen, a clearing write acts and ``irq`` changes
are given in `Status timing`_. ECC_UNCORRECTABLE is set when the
uncorrectable log takes a codeword. ECC_CORRECTED is set once each time the counter ECC_CORRECTED
goes from below ``ce_threshold`` to at or above it, by counting or by a
write of ``ce_threshold``, and never while ``ce_threshold`` is 0.
FILL_DONE is set when the last write of a fill has left the DFI.

ECC_CTRL and the injection registers may be written at any time.
``check_enable`` turns the checking of host reads on. ``scrub_enable``
lets the scrub unit start lines, and setting it when it was clear sends the
next scrub line to SCRUB_BASE. ECC_INJECT arms an injection with ``arm``,
which inverts the ECC_INJECT_DATA bits and the check bits of beat ``beat``
(0 to 15) of the first write whose data is fetched after the write that
set ``arm``. ``arm`` clears itself once that write's data has been sent,
and reads back as ECC_STATUS.INJECT_ARMED. A write of ECC_INJECT in the
cycle the data is sent takes effect and arms the next write.

Commands
~~~~~~~~

A refused CMD write gives PSLVERR, writes its code into CMD_ERROR and
changes nothing else. An accepted command clears CMD_ERROR. A refresh round
is owed while the refresh debt of a rank is above zero, outside self-refresh.
The read queue is taken as it was in the setup cycle of the CMD write. Each
command is checked against the rows of its own list in order, and the first
failing row gives the code. Init is running from the cycle after the access
phase of an accepted RUN_INIT until the last wait of its table has passed. This
includes the time in which a RUN_INIT accepted in a power state, or in the
cycle in which a controller update starts, waits for the bus to wake or the
update to end, so that the table played is the one written before RUN_INIT.

.. list-table:: Command refusals
   :header-rows: 1
   :widths: 20 56 24

   * - Command
     - Refused when
     - Code
   * - any
     - zero or several bits set, or one bit that names no command (bit 6
       and up, or bit 5 on the 32-bit build)
     - 10 ``EPH_ERR_COMMAND``
   * - LOAD_TIMING
     - state not Idle or Done, init running, STATE.WRITES_BUSY, a fill
       running, or on the two-rank build a change of ``ranks`` once
       INIT_DONE is set
     - 1 ``EPH_ERR_LOCKED``
   * -
     - the staged set changes a spacing (a timing field other than tREFI
       and fgr_mode) while a refresh round is owed or the read queue holds
       a request, or changes tREFI, fgr_mode or ``refresh_limit`` while a
       round is owed
     - 1 ``EPH_ERR_LOCKED``
   * -
     - timing check fails (below)
     - 2 ``EPH_ERR_TIMING``
   * -
     - refresh mode check fails
     - 3 ``EPH_ERR_REFRESH_MODE``
   * -
     - buffer check fails
     - 4 ``EPH_ERR_BUFFER``
   * -
     - policy check fails
     - 5 ``EPH_ERR_POLICY``
   * - RUN_INIT
     - state not Idle or Done, init running, a PHY update requested or
       acknowledged, a controller update from the start of its quiesce until
       it has ended, a fill running, or, once INIT_DONE is set, a refresh
       round owed or a request in the read queue
     - 1 ``EPH_ERR_LOCKED``
   * -
     - LOAD_TIMING not applied
     - 6 ``EPH_ERR_NO_TIMING``
   * -
     - PHY_READY low
     - 7 ``EPH_ERR_NO_INIT``
   * -
     - on the two-rank build, one of the first INIT_LEN entries names rank 1
       or both ranks while ``ranks`` is 1
     - 11 ``EPH_ERR_RANK``
   * - ARM
     - state not Idle or Done, init running, a capture write of the
       previous capture in flight, or a fill running
     - 1 ``EPH_ERR_LOCKED``
   * -
     - LOAD_TIMING not applied
     - 6 ``EPH_ERR_NO_TIMING``
   * -
     - init not done
     - 7 ``EPH_ERR_NO_INIT``
   * -
     - ``pre_count + 1 + post_count > 2 * size``, or on the ECC build
       ``> 2 * size - 1``
     - 8 ``EPH_ERR_ARM_SIZE``
   * - DISARM
     - state not Armed or Triggered
     - 9 ``EPH_ERR_NOT_ARMED``
   * - FORCE_TRIGGER
     - state not Armed
     - 9 ``EPH_ERR_NOT_ARMED``
   * - FILL (ECC build)
     - state not Idle or Done, init not done or running, STATE.WRITES_BUSY,
       or a fill running
     - 1 ``EPH_ERR_LOCKED``
   * -
     - applied ``scrub_size`` is 0
     - 4 ``EPH_ERR_BUFFER``

LOAD_TIMING checks the staging registers and, if they pass, copies them into
the working set in one cycle and sets TIMING_LOADED. It keeps the refresh
debt and the tREFI interval count. The new ``refresh_limit`` and refresh
mode apply from the cycle after the copy, and so does a lower tREFI. A count
at or above it then gives one tick and restarts from zero. A higher tREFI
applies from the next tick, so the interval running at the copy ends at the
old value. On the ECC build LOAD_TIMING also sends the next scrub line to the
applied SCRUB_BASE. FILL writes zero data with valid check bits over the
applied scrub range, and a fill runs from the accepted command until
FILL_DONE.

With the access phase of an accepted LOAD_TIMING in cycle A, the DFI command
of cycle A + 1 meets the old set, and from cycle A + 2 on every spacing of
the new set is met, also from commands issued before it. When the new set
differs from the old one in any field other than tREFI and fgr_mode, the DFI
carries no command in cycles A + 2 to A + 4. In cycle A + 4 the scheduler
treats every timing constraint, those of the power commands included, as if
every command had just been issued to every bank, as after an init table, so
the first command after it comes up to tXS + 3 clocks after the start of
cycle A + 4 (735 clocks with the reset set). A LOAD_TIMING that changes none
of these fields leaves the running spacings as they are.

The checks are:

.. list-table:: LOAD_TIMING checks
   :header-rows: 1
   :widths: 16 84

   * - Code
     - Refused when any holds
   * - timing
     - tRC < tRAS + tRP, tRAS < tRCD, tCCD_L < tCCD_S, tRRD_L < tRRD_S,
       tWTR_L < tWTR_S, tCL + 10 <= tCWL, tCWL < 16, tCL < 8, tCL or
       tCWL > 128, any of tRCD, tRP, tCCD_S, tREFI, tXP, tXS, tPD, tCSR
       equal to zero, tREFI <= max(tXS, tRFC, tRFCsb, 391) + 22, and on
       the two-rank build
       rank_rd_rd < 8, rank_wr_wr < 8, rank_rd_wr + tCWL < tCL + 8, or
       rank_wr_rd + tCL < tCWL + 8
   * - refresh mode
     - refsb_enable set with fgr_mode 0
   * - buffer
     - size 0, or base + size > 2^27 bursts, or on the ECC build
       scrub_base + scrub_size > 2^27 bursts. On the two-rank build the
       limit of both ranges is 2^27 x ``ranks`` bursts, and ``ranks`` other
       than 1 or 2 also fails.
   * - policy
     - wm_low >= wm_high, wm_high > 64, batch_count equal to zero,
       batch_min equal to zero or above 32, read_headroom above 64,
       batch_time >= age_cap, capture_age_cap equal to zero or above
       age_cap, refresh_limit < 2 or > 8, or on the ECC build
       scrub_interval or scrub_wait equal to zero

Staging registers
~~~~~~~~~~~~~~~~~

Staging registers are writable only while the capture state is Idle or Done
and init is not running. A write at any other time gives PSLVERR and changes
nothing (CMD_ERROR is not written). They can always be read. Bits outside
the fields read 0 and ignore writes. The working set used by the block
changes only through LOAD_TIMING, except the init table and INIT_LEN, which
RUN_INIT reads directly.

.. list-table::
   :header-rows: 1
   :widths: 8 18 44 30

   * - Offset
     - Register
     - Fields
     - Reset
   * - 0x040
     - T_CL_CWL
     - tCL [7:0], tCWL [15:8], tRCD [23:16], tRP [31:24]
     - 40, 38, 39, 39
   * - 0x044
     - T_RAS_RC
     - tRAS [7:0], tRC [15:8], tRRD_S [23:16], tRRD_L [31:24]
     - 77, 116, 8, 12
   * - 0x048
     - T_CCD_FAW
     - tCCD_S [7:0], tCCD_L [15:8], tCCD_L_WR [23:16], tFAW [31:24]
     - 8, 12, 48, 32
   * - 0x04C
     - T_WR_RTP
     - tWR [7:0], tWTR_S [15:8], tWTR_L [23:16], tRTP [31:24]
     - 72, 6, 24, 18
   * - 0x050
     - T_RFC
     - tRFC [9:0], tRFCsb [25:16]
     - 384, 312
   * - 0x054
     - T_REFI
     - tREFI [15:0], tREFSBRD [23:16]
     - 4680, 72
   * - 0x058
     - T_PD
     - tXP [7:0], tXS [25:16]
     - 18, 732
   * - 0x05C
     - REF_CTRL
     - fgr_mode [0], refsb_enable [1], refresh_limit [7:4]
     - 1, 1, 4
   * - 0x060
     - BUF_BASE_LO
     - byte address [31:6] in [31:6], [5:0] read 0
     - 0
   * - 0x064
     - BUF_BASE_HI
     - byte address [32] in [0], on the two-rank build [33:32] in [1:0]
     - 0
   * - 0x068
     - BUF_SIZE
     - size in bursts [26:0], on the two-rank build [27:0]
     - 0
   * - 0x06C
     - PRE_COUNT
     - records kept before the trigger [27:0]
     - 0
   * - 0x070
     - POST_COUNT
     - records stored after the trigger record [27:0]
     - 0
   * - 0x074
     - AGE
     - age_cap [11:0], cycles; [31:12] read 0
     - 1000
   * - 0x078
     - WATERMARK
     - wm_high [6:0], wm_low [14:8], batch_count [21:16]; [30:24] are
       reserved, ignore writes and read 0
     - 64, 40, 20
   * - 0x07C
     - BATCH_TIME
     - batch_time [15:0], cycles after which an unblocked read is due
     - 320
   * - 0x080 to 0x090
     - HASH_BG0, HASH_BG1, HASH_BG2, HASH_BA0, HASH_BA1
     - row mask [15:0]
     - 0
   * - 0x094
     - IDLE
     - idle_pd [15:0], idle_sr [31:16], cycles
     - 1000, 20000
   * - 0x098
     - UPDATE
     - phyupd_limit [11:0], ctrlupd_interval [31:16], cycles, 0 is off
     - 1796, 0
   * - 0x09C
     - INIT_LEN
     - init table entries to play [6:0], values above 64 play 64
     - 0
   * - 0x0A0
     - T_POWER
     - tPD [7:0], tCSR [15:8], tCPDED [23:16], DRAM clocks
     - 18, 36, 12
   * - 0x0A4
     - CAPTURE_AGE
     - capture_age_cap [11:0], cycles
     - 192
   * - 0x0A8
     - ADMIT
     - batch_min [5:0], reads; read_headroom [14:8], records
     - 20, 13
   * - 0x0AC
     - SCRUB_BASE (ECC build)
     - scrub_base [26:0], first burst address of the scrub range, [27:0]
       on the two-rank build
     - 0
   * - 0x0B0
     - SCRUB_SIZE (ECC build)
     - scrub_size [26:0], bursts, 0 is an empty range, [27:0] on the
       two-rank build
     - 0
   * - 0x0B4
     - SCRUB_INTERVAL (ECC build)
     - scrub_interval [23:0], cycles between scrub line starts
     - 1024
   * - 0x0B8
     - SCRUB_WAIT (ECC build)
     - scrub_wait [15:0], cycles after which a scrub read makes a read
       phase due
     - 2048
   * - 0x0BC
     - HASH_RANK (two-rank build)
     - row mask of the rank bit [15:0]
     - 0
   * - 0x0C0
     - RANK_CTRL (two-rank build)
     - ranks present, ``ranks`` [1:0], 1 or 2
     - 1
   * - 0x0C4
     - T_RANK (two-rank build)
     - rank_rd_rd [7:0], rank_wr_wr [15:8], rank_rd_wr [23:16],
       rank_wr_rd [31:24], DRAM clocks from a column command of one rank to
       one of the other
     - 16, 16, 18, 14
   * - 0x400 + 16n
     - INIT_TABLE(n), n = 0..63
     - word 0x0: cmd [3:0], bg [6:4], bank [9:8], and on the two-rank build
       rank [13:12] (0 rank 0, 1 rank 1, 2 both); word 0x4: address or
       data [17:0]; word 0x8: wait in DRAM clocks [15:0]; word 0xC reads 0 and ignores
       writes
     - 0

Status and counters
~~~~~~~~~~~~~~~~~~~

All are read-only. Counters are 32 bits, saturate at their maximum and are
cleared by COUNTER_CLEAR. Reading a ``_LO`` word latches its ``_HI`` word,
and the next ``_HI`` read returns the latched value, so a 33-bit or 64-bit
value read ``_LO`` first is never torn. A ``_HI`` read without a ``_LO`` read
before it returns the value latched by the last ``_LO`` read, or 0 after
reset.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Offset
     - Register
     - Value
   * - 0x100, 0x104
     - TRIG_ADDR_LO, _HI
     - trigger pointer, bits [31:0] and [32], or [33:32] in [1:0] on the
       two-rank build
   * - 0x108, 0x10C
     - OLDEST_LO, _HI
     - oldest pointer
   * - 0x110, 0x114
     - COMMIT_LO, _HI
     - commit pointer
   * - 0x118, 0x11C
     - RECORDS_LO, _HI
     - record count ``H``, 64 bits
   * - 0x120
     - LOSS_TOTAL
     - records dropped on overflow, all streams
   * - 0x124
     - ORDER_ERRORS
     - records dropped for order errors
   * - 0x128
     - ORDER_STREAMS
     - sticky order error bit per stream [7:0]
   * - 0x140 + 4n
     - LOSS_STREAM(n)
     - records dropped on overflow by stream ``n``
   * - 0x160
     - ROW_HITS
     - column commands that follow another on their bank since its last ACT
   * - 0x164
     - ROW_MISSES
     - first column commands on their bank after an ACT, other than conflicts
   * - 0x168
     - ROW_CONFLICTS
     - first column commands on their bank after an ACT, where the bank was
       closed by a request's PRE
   * - 0x16C
     - HOST_READS
     - AXI read bursts answered OKAY
   * - 0x170, 0x174
     - LAT_SUM_LO, _HI
     - sum of read latencies, 64 bits
   * - 0x178
     - LAT_MAX
     - largest read latency
   * - 0x17C
     - REF_MAX_POSTPONE
     - largest refresh debt reached, in rounds
   * - 0x180
     - PD_ENTRIES
     - PDE commands issued
   * - 0x184
     - SR_ENTRIES
     - SRE commands issued
   * - 0x188
     - ECC_CORRECTED (ECC build)
     - correctable codewords found
   * - 0x18C
     - ECC_UNCORRECTABLE (ECC build)
     - uncorrectable and poisoned codewords found
   * - 0x190
     - ECC_CE_ADDR (ECC build)
     - burst address of the logged correctable codeword [26:0], [27:0] on
       the two-rank build
   * - 0x194
     - ECC_CE_INFO (ECC build)
     - beat [3:0], syndrome [15:8], source [17:16], valid [31]
   * - 0x198
     - ECC_UE_ADDR (ECC build)
     - burst address of the logged uncorrectable codeword [26:0], [27:0] on
       the two-rank build
   * - 0x19C
     - ECC_UE_INFO (ECC build)
     - beat [3:0], syndrome [15:8], source [17:16], poisoned [18],
       valid [31]
   * - 0x1A0
     - ECC_STATUS (ECC build)
     - FILL_BUSY [0], FILL_DONE [1], SCRUB_BUSY [2], INJECT_ARMED [3]
   * - 0x1A4
     - SCRUB_POS (ECC build)
     - burst address of the scrub line started last [26:0], [27:0] on the
       two-rank build
   * - 0x1A8
     - SCRUB_PASSES (ECC build)
     - completed passes over the scrub range
   * - 0x1AC
     - RMW_COUNT (ECC build)
     - read-modify-writes issued

Read latency is counted for every read burst answered OKAY, in cycles from
its AR handshake to the handshake of its first R beat. ROW_HITS, ROW_MISSES and
ROW_CONFLICTS add up to the number of RD and WR commands issued for requests.
They class each RD and WR by its bank's history, not by its request. The
first column command on a bank after an ACT is a miss or a conflict, whether
the ACT was issued for a request or played from the init table, and every
later one up to the next ACT is a hit. It is a conflict if the scheduler's
last PRE, PREab or REFab to the bank before that ACT was a PRE issued for a
request, and a miss if it was a refresh's PRE, a PREab or a REFab, or if the
scheduler had not closed the bank since reset. The init table's PRE, PREab
and REFab are not counted as closes. So the RD and WR of a read-modify-write
count as a miss or conflict and a hit, and the first request to a row that
an init table left open counts as a miss.
COUNTER_CLEAR also clears ORDER_STREAMS. REF_MAX_POSTPONE is cleared only by
reset.

ECC_CORRECTED and ECC_UNCORRECTABLE count codewords, so they may step by up
to eight in one cycle. SCRUB_PASSES and RMW_COUNT are counters like the
others. The two logs hold the first codeword of their kind found while
their valid bit is low, and keep it until ECC_LOG_CLEAR clears them to 0. A
codeword found in the cycle of the clearing write is taken by the cleared
log. Within one decode cycle the first line in RD order is logged, and
within a line the lowest beat. Source is 0 for a host read, 1 for the read
of a read-modify-write and 2 for a scrub read, and poisoned is set for a
codeword with the poison syndrome. COUNTER_CLEAR does not clear the logs.
ECC_STATUS.FILL_DONE is set when a fill ends and cleared by the next
accepted FILL.

Status timing
~~~~~~~~~~~~~

An event reaches its register through the pipeline stages between the port
and the register, so a status field, counter, log or interrupt bit shows it a
fixed number of cycles ``d`` after the event is seen at a port. The events
without a fixed delay are described after the table. A read whose access
phase is in cycle ``A`` shows the events of cycles up to ``A - d`` and none
later. For an event in cycle ``p``, an interrupt bit is
set on the edge that ends cycle ``p + d - 1`` (its set cycle), and the bit
and ``irq`` are first high in cycle ``p + d``. Where the register shows a
level that falls, such as a busy bit, ``d`` applies to the fall.

The fields that describe one event change on the same clock edge. This holds
within one register, for a status field and the pointer, log or counter of the
same event, and for an interrupt status bit, which is set on the edge on which
the field that it reports changes. Such fields share a row of the table below,
or have rows with the same ``d``, so that no read and no sequence of reads
shows part of an event.

.. list-table:: Status delays
   :header-rows: 1
   :widths: 34 52 14

   * - Register or bit
     - Event in cycle ``p``
     - ``d``
   * - TIMING_LOADED, CMD_ERROR, IRQ_ENABLE, ECC_CTRL, ECC_INJECT
     - access phase of the APB write
     - 1
   * - STATE capture state after ARM or DISARM, STATE.LOSS, ORDER_ERROR and
       TRIGGER_SEEN cleared by ARM, RECORDS, OLDEST, COMMIT and TRIG_ADDR
       reset by ARM
     - access phase of the accepted CMD write
     - 2
   * - STATE.INIT_BUSY rising
     - access phase of the accepted RUN_INIT write
     - 2
   * - STATE.INIT_DONE, INIT_BUSY falling, IRQ_STATUS.INIT_DONE
     - cycle ``E`` holding the last DRAM clock of the last entry's wait
     - 2
   * - STATE.PHY_READY
     - ``dfi_init_complete``
     - 1
   * - STATE.POWER to 1, 2 or 0, PD_ENTRIES, SR_ENTRIES
     - PDE, SRE, PDX or SRX in a DFI command slot
     - 2
   * - IRQ_STATUS.UPDATE_TIMEOUT
     - cycle ``r + phyupd_limit`` without the ack
     - 2
   * - STATE.ORDER_ERROR, IRQ_STATUS.ORDER_ERROR, ORDER_ERRORS,
       ORDER_STREAMS
     - order error record at the stream port
     - 4
   * - STATE.LOSS, IRQ_STATUS.LOSS, LOSS_TOTAL, LOSS_STREAM(n)
     - dropped record at the stream port
     - 5
   * - STATE capture state Triggered, STATE.TRIGGER_SEEN, TRIG_ADDR,
       IRQ_STATUS.TRIGGER
     - trigger record stored by the trace buffer
     - 1
   * - RECORDS, OLDEST
     - burst handed to the write queue
     - 1
   * - COMMIT
     - burst ``k`` passed, cycle ``s(k)``
     - 4
   * - STATE capture state Done, STATE.WRITES_BUSY falling after capture
       writes, IRQ_STATUS.CAPTURE_DONE
     - last burst ``K`` of the capture passed, cycle ``s(K)``
     - 4
   * - STATE.WRITES_BUSY falling after other writes
     - last write data phase on the DFI
     - 1
   * - ROW_HITS, ROW_MISSES, ROW_CONFLICTS
     - RD or WR in a DFI command slot
     - 2
   * - HOST_READS, LAT_SUM, LAT_MAX
     - R handshake of the burst's first beat, or of its last beat on the
       ECC build
     - 4
   * - ECC_CE_ADDR, ECC_CE_INFO, ECC_UE_ADDR, ECC_UE_INFO, ECC_CORRECTED,
       ECC_UNCORRECTABLE, IRQ_STATUS.ECC_UNCORRECTABLE, IRQ_STATUS.ECC_CORRECTED
       by counting (ECC build)
     - ``dfi_rddata_valid`` phase carrying the codeword
     - 5
   * - IRQ_STATUS.ECC_CORRECTED by a threshold write (ECC build)
     - access phase of the ECC_CTRL write
     - 1
   * - ECC_STATUS.FILL_BUSY rising, ECC_STATUS.FILL_DONE cleared (ECC build)
     - access phase of the FILL write
     - 1
   * - ECC_STATUS.FILL_BUSY falling, ECC_STATUS.FILL_DONE,
       IRQ_STATUS.FILL_DONE (ECC build)
     - last data phase of the last fill write on the DFI
     - 2
   * - ECC_STATUS.INJECT_ARMED falling (ECC build)
     - last data phase of the injected write on the DFI
     - 1
   * - RMW_COUNT (ECC build)
     - WR of the read-modify-write in a DFI command slot
     - 3

The command pulses are taken one cycle after the access phase of the CMD
write, which is why the capture state and INIT_BUSY have ``d`` = 2.
FILL_BUSY falls on the edge that sets FILL_DONE, so a read of ECC_STATUS
never shows both low between an accepted FILL and the next one. A
RUN_INIT accepted in a power state, or in the cycle in which a controller
update starts, starts its table later, once the bus is active and the update
has ended, but INIT_BUSY rises with the same delay.

For the last init table entry, with its command in slot ``s`` of DFI cycle
``c`` and a wait of ``w`` DRAM clocks (1 when the wait is 0), ``E`` is
``floor((4c + s + w - 1) / 4)``. With INIT_LEN 0, ``E`` is the cycle holding
the last DRAM clock of the tRFC + tCWL + 8 + tWR wait.

``s(k)`` is the cycle in which the committed pointer passes burst ``k``, as
defined under `Pointers`_. ``s(K)`` is the last capture data phase, unless
the pointer, which passes one burst a cycle, is still passing bursts that
completed out of order before it. A DISARM in cycle ``p`` with no capture
write in flight and no record waiting for its partner shows Stopping in a
read at ``p + 2`` only, with WRITES_BUSY high, and Done from ``p + 3``, when
IRQ_STATUS.CAPTURE_DONE is set.

``r`` is the first cycle with ``dfi_phyupd_req`` high. A request that rises
while a controller update is requested, or before its ``dfi_ctrlupd_ack``
has dropped, starts its count when the update unit returns to idle, so
UPDATE_TIMEOUT is set later by that wait.

The trigger, RECORDS and OLDEST have no fixed delay from the stream ports. A
record leaves the merger only after every other stream's head or heartbeat
has passed it, so it is stored at least 6 cycles after it arrives, and later
by as long as the other streams hold it. The store shows in the capture
state, TRIGGER_SEEN, TRIG_ADDR and IRQ_STATUS.TRIGGER one cycle later. A
burst is handed to the write queue when the queue takes it and the commit
window has room. SCRUB_POS, SCRUB_BUSY, SCRUB_PASSES and REF_MAX_POSTPONE
follow the scrub and refresh units' own schedules and are not tied to a port
event.

A clearing write of IRQ_STATUS whose access phase is in cycle ``W`` clears
the bits of events with ``p + d <= W``. It leaves set a bit whose set cycle
is ``W`` or later, so a clearing write acts on exactly the events that a
read in the same cycle shows. ``irq`` is high in every cycle in which an
IRQ_STATUS bit and its IRQ_ENABLE bit are both set. It rises in cycle
``p + d``, falls in cycle ``W + 1`` after a clearing write when no other
enabled bit is set, and follows an IRQ_ENABLE write from ``W + 1``.

A COUNTER_CLEAR whose access phase is in cycle ``W`` discards the counter
events of cycles up to ``W - d + 2``, which is two cycles more than a read
in ``W`` shows, and counts the events from ``W - d + 3`` on. Every counter
it clears, and ORDER_STREAMS, reads 0 in cycle ``W + 1``. An ECC_LOG_CLEAR in cycle
``W`` empties a log that holds a codeword of cycle ``W - 5`` or earlier, and
a codeword of cycle ``W - 4`` is taken by the cleared log.

Init, update and refresh
------------------------

After reset release the block raises ``dfi_init_start`` and holds it until
``dfi_init_complete`` is seen high. It is low from the cycle after the first
cycle with ``dfi_init_complete`` high. RUN_INIT then plays INIT_LEN entries of
the init table in order, exactly as written. Each entry drives its command
in one slot and waits its wait count in DRAM clocks before the next. The
scheduler issues nothing while the table plays, and INIT_DONE is set when
the last wait has passed.

Before the first entry plays, the scheduler is quiesced as for an update,
and the player then waits tRFC + tCWL + 8 + tWR DRAM clocks, so that no
refresh, write recovery or other spacing of a command issued before RUN_INIT
is still running when the table starts. With INIT_LEN 0 no entry plays, and
RUN_INIT ends as after a table once the quiesce and this wait have passed.
A table may end with banks open or
with a REFab in progress. The block tracks the bank state that the played
ACT, PRE, PREab and REFab commands leave, and after the last wait it treats
every timing constraint as if every command had just been issued to every
bank. The player may stretch a wait by a few cycles to pass these bank
changes on, which is legal because waits are minimum spacings. A word-0
write of an INIT_TABLE entry whose command is RD, WR or REFsb completes
with PSLVERR and changes nothing, because the player has no data path to
give a RD or WR its read enables or write data, and a REFsb played outside
the block's refresh rounds would break the round rule. The first scheduler
command after the table therefore comes no earlier than the longest spacing
of the timing set that applies to that command (at most tRFC) after the
last wait, and it is legal for the state the table left.

A PHY update request that arrives while the table plays is acknowledged, as
below, once the current entry's command and its data phases are done. The
current wait goes on counting during the update, and the next entry plays
only after both the wait and the update have ended, so a wait is only ever
stretched. The ``phyupd_limit`` bound holds during a table as at any other
time. A controller update that falls due while the table plays is requested
after the table ends. A RUN_INIT after the first keeps the refresh account,
and the rounds that fall due while its table plays are paid after it.


Take cycle r as the first cycle with ``dfi_phyupd_req`` high. The block
first prepares the update in three steps. A read phase under way at r runs
to its end, and no other read phase is decided from cycle r on except the
update's own. The write queue is drained toward ``wm_low``. The update's
read phase then takes every unblocked waiting read (as limited below), once
``wm_low`` less the write queue's entries covers its cost, or at the
latest ``phyupd_limit`` - 203 cycles after r. A read phase formed in the
drain step for a drained queue, a starved write phase or a late read is the
update's only when that room covers it and no REFsb of capture's bank index
is requested, and is otherwise an ordinary phase after which the drain
goes on. While a REFsb of capture's bank index is requested the drain step
does not end. Last, the scheduler stops
issuing at the first cycle after that phase (or at once if no unblocked
read waits) in which the mode is Write, or Read with no unblocked read
pending, and the write queue holds at most ``wm_low`` entries, and at the
latest in cycle r + ``phyupd_limit`` - 32, also in the middle of a write
drain. With ``phyupd_limit`` below 203 there is no preparation, and the
scheduler stops at r. The grant limit is the sum of three terms: the drain
(1,593 cycles, a read phase under way, a REFsb of capture's bank index with
a read phase during it, a late read's phase and the drain to the update
phase's level), the update's read phase (171) and the quiesce (32). The
reset value 1,796 is that sum, and the block assumes a PHY that accepts the
ack that late. Stopping means that no command is picked from
that cycle on. A command picked before it still reaches the DFI, at most 4
cycles later. In a power state or while the init table plays it stops at r.
``dfi_phyupd_ack`` is raised once no command is pending and the last data
phase has passed, and held until the request drops, after which scheduling
resumes. The ack is on time if it is high in some cycle up to
r + ``phyupd_limit``. Otherwise ``IRQ_UPDATE_TIMEOUT`` is raised once for that
request, and the ack still follows when the bus is quiet. When ``ctrlupd_interval`` is not zero, the
block counts the cycles in which no update runs, from the end of the
previous controller update or of the first init table. When the count reaches
``ctrlupd_interval``, the scheduler is quiesced in the same way, and
``dfi_ctrlupd_req`` is raised and dropped after ``dfi_ctrlupd_ack``. A
controller update that falls due while the refresh debt is at
``refresh_limit`` or above is not started until the debt has fallen below
the limit, which happens when the round at the limit is paid, before the
next tREFI tick. The count stays at its due value meanwhile, so the update
is delayed, not dropped. A controller update already started when the debt
reaches the limit runs to its end. Refresh debt keeps growing during an
update.

Refresh is issued by the block. In FGR mode with ``refsb_enable`` set, REFsb
commands are issued in rounds, each bank index once per round, and REFab only
between rounds. DDR5 banks of one index share one refresh row counter that
advances once every index has had its REFsb, so an index never gets a second
REFsb before every index has had one. Debt is counted in rounds, one per
tREFI. It may be postponed up to ``refresh_limit`` rounds and pulled in by as
many. A debt of ``refresh_limit`` rounds is allowed, and the round that
would take it past the limit is paid before the next tREFI tick, so the
deadline falls one tREFI after the debt reaches the limit. The block forces
the missing REFsb at the latest 240 cycles before that tick, which covers
one PHY update of at most 128 cycles from the ack to the request's drop. A
longer update can take the debt past the limit. A controller update never
does, at any ``ctrlupd_interval``, as long as the PHY acknowledges it within
128 cycles, because none is started at the limit. The device model
checks tRFC, tRFCsb, the round rule and the deadline, and flags a debt above
``refresh_limit``. REF_MAX_POSTPONE keeps its meaning, the largest debt
reached.


Scheduling rules
----------------

The scheduler issues at most one column command (RD or WR) and one row
command per cycle, in different slots. The column command takes its earliest
legal slot and the row command the earliest legal slot clear of it. No
column command is picked beside the urgent owner's PRE or ACT, so that the
owner's command takes its earliest legal slot.
Column commands go to row hits of the current mode's queue, oldest first.
Row commands go to the oldest request whose ACT or PRE is legal, and a PRE is
taken only when no request of the current mode hits the bank's open row.
Row commands for requests of the other mode go only to banks that the
current mode does not use.

A request that has waited ``age_cap`` cycles is urgent. Of the urgent
requests of both queues, the one accepted first into its queue is the
urgent owner. Of a read and a write accepted in the same cycle, the read
counts as first. This order holds for waits of any length. The owner owns
its bank, goes first among column and row commands, and its PRE is issued
without waiting for hits. A capture write that has waited
``capture_age_cap`` cycles goes first among writes and owns nothing.

The mode is Write, Prep or Read. Write and Prep issue WR, Read issues RD. A
ready hit is a pending request, not blocked by partial forwarding, whose
bank is open on its row, that its bank's owner allows, and whose bank index
has no urgent refresh. ``switch_ok`` is true once a column command of the
current mode has issued since the last switch, once 16 cycles without a
column command have passed since it (cycles in which the scheduler is held
are not counted), and while the current queue has no pending request. The
16-cycle limit lets a phase that cannot issue at all, because another owner
holds the bank of every pending request of its mode, end within the idle
bound. A read is due once it has waited
``batch_time`` cycles, unblocked. The read batch is formed at the
transition into Prep or Read, as given below. In Read the batch owns every bank
that a batch read addresses, and in Prep every such bank whose open row no
pending write hits: an owned bank takes column commands only while a batch
read hits its open row, and its PRE and ACT go only to batch reads, oldest
first. The urgent owner's bank is owned by it instead.
An owned bank takes no column command for another row.

A read phase is admitted against the capture room it uses. With ``w`` the
write queue's entries, the room is ``wm_high`` - ``w`` - 5 bursts, and a
phase of ``n`` reads costs ``ceil(max(20 + 2n, f) / 3)`` bursts, where the
floor ``f`` is 54, 78 or 102 cycles when the deepest chain of eligible
reads in a bank with a pending write hit on its open row is one, two or
three reads, and otherwise 21, 45 or 69 for the deepest chain elsewhere.
A phase is admitted when the room covers at least ``batch_min`` reads, no
stream FIFO holds ``fifo_depth`` - 8 records or more, every stream FIFO
has at least ``read_headroom`` free records, no fill is past its last insert
(Fill), no due read waits in a bank index whose REFsb is requested, and
no REFsb of capture's bank index is requested. The batch is then the oldest eligible reads
that the room covers. A read is eligible when it is unblocked, has been
queued for a cycle, has fewer than three older pending reads to other
rows of its bank, and its bank index has no REFsb requested that is not
forced. A batch read whose bank index gets such a REFsb leaves the
batch. A host read that leaves a batch unserved (P3, R3, U or this rule)
makes the next read phase due. Every transition into Write (P3, R2, R3,
U) drops the batch. A host read left in it makes the next read phase due.
The scrub read's batch bit is cleared, and it does not make a phase due. A
host read that is eligible and has waited 866 cycles (LateAge, fixed) is
late. Capture is critical when a stream FIFO holds ``fifo_depth`` - 8
records or more, or when the write queue holds at least ``wm_high`` entries
and no read of the current batch has waited LateAge cycles. Once a batch
read has waited that long, or once U has taken the batch to Read, the write
queue check stays off until the batch is done.

.. list-table:: Mode transitions
   :header-rows: 1
   :widths: 9 9 12 70

   * - From
     - To
     - Name
     - Condition
   * - Write
     - Prep
     - P1 due
     - admitted, and a read is due, or ``batch_count`` unblocked reads
       wait, or a read left a batch unserved, or an update's read phase is
       wanted (above). Forms the batch.
   * - Write
     - Read
     - W3 drained
     - no write pending and a read ready hit. Forms the batch.
   * - Write
     - Read
     - W4 starved
     - no WR for 16 cycles and a read ready hit. Forms the batch.
   * - Prep
     - Read
     - P2 open
     - every bank the batch owns is open on the row of one of its batch
       reads, or Prep has lasted 64 cycles, or no write is pending, or a
       batch read has waited LateAge cycles
   * - Prep
     - Write
     - P3 abort
     - capture critical, or no batch read is left. A batch formed empty
       ends Prep in its first cycle.
   * - Read
     - Write
     - R2 batch done
     - no batch read left and a write ready hit
   * - Read
     - Write
     - R3 capture
     - capture critical and a write ready hit
   * - any
     - other mode
     - U urgent
     - the urgent owner is of the other mode's queue and a ready hit. To
       Read it forms a batch.
   * - Write
     - Read
     - W5 late
     - a host read that is eligible has waited 866 cycles (LateAge,
       fixed), no stream FIFO holds ``fifo_depth`` - 8 records or more, the
       update step is not Done, and no W5 phase has returned to Write in
       the last 306 cycles (LateGap, fixed). Forms the batch from every
       eligible read. When the write queue holds at most ``wm_high`` - 8
       entries at the formation, a read that only the chain limit kept
       out, with its three older reads to other rows of the bank in the
       batch, joins the batch once the first of them has its RD.

Every transition except P1 and P3 needs ``switch_ok``. While the urgent
owner belongs to the current mode and is a ready hit, only U can fire. When
several transitions hold, the first row of the table names the one taken. A
read leaves the batch when its RD issues. After reset the mode is Read with
no batch.

A REFsb below the refresh limit is not requested for a bank index that
holds a batch read or a due read, nor while the mode is Prep or Read
(except the one of capture's index below), and while an update is prepared
not for an index that holds any unblocked read. Once requested it goes
ahead. When
the refresh round waits only for the bank index that capture writes, its
REFsb is requested two cycles after a P1 whose room is at least 56 bursts
and whose batch holds no read of that index, or while no unblocked read is
pending and the room is at least 46, but never while an update is being
prepared. Once the debt is at least ``refresh_limit`` - 1 it is also
requested in the first cycle in Write in which the write queue holds at
most ``wm_high`` - 5 entries, no stream FIFO is short of ``read_headroom``,
no update is being prepared, no due read waits in that index, and no host
read, pending or blocked, has waited 428 cycles (OwnAge, fixed). At the
limit such a cycle may also fall in an update's drain step before any read
phase has formed in it. Below the limit no REFsb of capture's bank index is
requested from the first cycle with ``dfi_phyupd_req`` high until the
update has ended, even when the cycle in Write that qualified it came just
before. While it is requested, no read phase is admitted.
No REFsb below the limit, nor capture's own short of the forced request,
is requested while an eligible host read has waited 802 cycles
(LateAge - 64). At the limit a REFsb of any other index is requested at
once, whatever the reads and the mode.

Under the load of the zero-loss target, with the reset values, a host read
has its first R beat within 1,024 cycles of its AR handshake and no record
is lost. A host read that reaches LateAge eligible has its first R beat
within 1,024 cycles unless a read accepted before it has not yet had its
first R beat, or, after it has waited 802 cycles, the scheduler is
held, an urgent write switches the mode to Write, a stream FIFO reaches
``fifo_depth`` - 8 records, or a refresh of its bank index reaches the
refresh limit.

Two further bounds hold while no refresh, update, power state or init holds
the bus. The urgent bound: the urgent owner, once it is a ready hit of the
current mode with its timers met, issues within 8 cycles. The count
restarts when another request becomes the owner. The idle bound: the DFI
carries no command for more than 24 cycles while either queue holds a ready
hit whose timers are met, and no batch read waits for its row. The
following cases count as holding the bus or waiting for a row:

* An update holds the bus from cycle r, the first cycle of its request,
  until scheduling resumes after it.
* A refresh holds the bus while ``switch_ok`` is false, from its request
  until (tRFC + tRCD) / 4 + 8 cycles after it issues.
* A batch read waits for its row until the timers of its RD are met, tRCD
  after its ACT and the column spacings included.
* The urgent owner, while it is a ready hit of the current mode and keeps
  the mode, holds the bus until the timers of its column command are met,
  unless another request of that mode is a ready hit with its timers met.

Power-down and self-refresh
---------------------------

The block is idle when the capture state is Idle or Done, init is done and
no RUN_INIT is pending or playing, both queues are empty, no AXI transaction
is in flight, no write data is still to leave the DFI, and no read data is
still to return. An idle counter counts consecutive idle cycles. Refresh
commands and updates do not clear it, and an update does not make the block
leave a power state by itself. Entry waits while a PHY or controller update
is requested or acknowledged.

When the counter reaches ``idle_pd`` (not zero) the block closes every bank
with PREab and issues PDE. When it reaches ``idle_sr`` (not zero) the block
leaves power-down if it is in it, pays every owed refresh round, closes every
bank and issues SRE. A zero field disables its state. While in either state
the DFI carries no command but the exit command, PDX or SRX. The block leaves
the state when work arrives (an AXI request accepted, ARM, RUN_INIT, a
controller update due) and, in power-down only, when the refresh debt reaches
``refresh_limit``. After a refresh wake it pays the refreshes owed, pulls in
as when idle, and enters power-down again at once, because the idle count is
kept. Work that arrives while the block closes banks or pays refreshes before
PDE or SRE, or while it leaves power-down on its way to self-refresh, returns
it to the active state. A PDE or SRE already placed on the DFI completes,
and the exit follows after tPD or tCSR.

.. list-table:: Power timing, DRAM clocks
   :header-rows: 1
   :widths: 16 54 30

   * - Spacing
     - From, to
     - Reset value
   * - tCPDED
     - PDE or SRE to any other command
     - 12
   * - tPD
     - PDE to PDX
     - 18
   * - tCSR
     - SRE to SRX
     - 36
   * - tXP
     - PDX to the next command
     - 18
   * - tXS
     - SRX to the next command, tRFC1 + 10 ns
     - 732

PDE and SRE are issued only with every bank closed, tRP after the PREab,
tRFC or tRFCsb after the last refresh, and after the last write's data and
tWR. A refresh round that falls due after the block has begun
its entry to self-refresh, at most tRFC + 8 clocks before SRE, may still be
owed at SRE, because the device refreshes every row itself from SRE on. The refresh interval keeps running in power-down. In self-refresh the
refresh account is frozen, and at SRX the debt is zero, no round is open and
the interval restarts, because the device has refreshed every row itself. The
first refresh after SRX is therefore due one tREFI after it, as after init.

A host read accepted in power-down, with no other request queued, has its
first R beat within (tPD + tXP + tRCD + tCL + 8) / 4 + 24 cycles of its AR
handshake, which is 55 cycles with the reset set. In self-refresh the bound
is (tCSR + tXS + tRCD + tCL + 8) / 4 + 24 cycles, 238 with the reset set.
Divisions round up. A read that arrives too late to stop a PDE or SRE is
served as one accepted in that state, with its bound counted from the PDE
or SRE. A read that arrives during the hold of a LOAD_TIMING (Commands) or
an init table has these bounds counted from the end of the hold or table.

A PHY update request in either state is acknowledged without leaving it,
within the ``phyupd_limit`` bound, and an exit wanted meanwhile waits for the
request to drop. A controller update due in either state wakes the bus
first, and the block returns to the state after it without a new idle count.

Reset
-----

``rst_n`` is asynchronous and active low. Its release is synchronized to
``clk`` inside the block. While reset is applied:

* ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready`` and ``apb_pready``
  are low, so no transfer is accepted,
* ``s_axi_bvalid``, ``s_axi_rvalid`` and ``irq`` are low,
* every DFI command slot carries NOP, and every ``dfi_wrdata_en``,
  ``dfi_rddata_en``, ``dfi_ctrlupd_req``, ``dfi_phyupd_ack`` and
  ``dfi_init_start`` is low.

Every register returns to its reset value and every queue, FIFO and
outstanding transfer is discarded. A reset in the middle of traffic loses the
outstanding AXI transfers without responses, and DRAM contents are undefined
afterwards because refresh stops. The block does not know the DRAM's state
after a reset: a DRAM left in power-down or self-refresh stays there, and the
firmware's init table must bring it out (for example with SRX) before RUN_INIT
completes. From the first cycle after the synchronized
release, APB accesses complete normally, AXI requests are accepted and
answered SLVERR until init is done, and stream records are discarded until
an ARM is accepted.

ECC build
---------

The build option ``CFG.ecc`` (``EphCfgEcc``, or ``EphCfgBuild`` with the
macro ``EPH_ECC_BUILD`` defined) adds sideband ECC for a 40-bit ECC
subchannel. Everything in the sections above holds on the ECC build, except
where this section says otherwise. The ECC registers are described with the
other registers.

Data ports and code
~~~~~~~~~~~~~~~~~~~

``dfi_wrdata`` and ``dfi_rddata`` carry 80 bits a phase, two 40-bit beats with
beat ``2k`` in bits [39:0]. Each beat is data [31:0] and check bits [39:32],
and data bits ``[31:0]`` of beat ``b`` are line bits ``[32b+31:32b]``.
``dfi_wrdata_mask`` is always 0, because every write is a full line.

Every beat is one codeword of a Hsiao SEC-DED code. Check bit ``i`` of data
``d`` is the XOR of the ``d[j]`` for which column ``j`` of H has bit ``i``
set. The 32 data columns are given by ``rtl/eph_ecc_h.svh``, generated by
``rtl/gen_eph_ecc_h.py``. Data bit ``8k + r`` has the column ``v_k`` rotated
left by ``r`` bits in 8 bits, with ``v_0`` to ``v_3`` equal to ``8'h07``,
``8'h0B``, ``8'h0D`` and ``8'h13``. The check-bit columns are the unit
vectors.

The block stores the check bits XOR ``8'h03``. On a read, the syndrome is the
read check bits XOR ``8'h03`` XOR the check bits of the read data, and it
classifies the codeword:

.. list-table:: Decoding
   :header-rows: 1
   :widths: 34 66

   * - Syndrome
     - Result
   * - zero
     - clean
   * - data column ``j``
     - correctable, data bit ``j`` inverted
   * - a unit vector
     - correctable, data as read
   * - ``8'h1F``
     - poisoned, which counts as uncorrectable
   * - any other
     - uncorrectable

A poisoned codeword is written with its check bits XOR ``8'h1F`` on top of
the stored constant. All-zero and all-one beats read as uncorrectable.

Writes
~~~~~~

Capture writes and full host chunks are written with fresh check bits. A host
chunk whose byte mask is not full is done as a read-modify-write: the block
reads the line, then writes it whole with the chunk's bytes merged over the
decoded line. DRAM ends up with the same bytes as after a masked write. The
read of a read-modify-write is issued only after every older write to the
line has issued, and no younger write to the line issues before the
read-modify-write's WR. Per codeword, the written check bits are:

* fresh, when the chunk writes all four bytes of the codeword, whatever the
  read found. An error found there is neither counted nor logged.
* fresh over the corrected data, when the read found it clean or
  correctable.
* poisoned, over the data as read, when the read found it uncorrectable or
  poisoned and the chunk does not write all four of its bytes.

At most four read-modify-writes are queued. A further partial chunk, and any
host write chunk to a line that has a read-modify-write waiting for its read,
is held at the write queue's insert, and the AXI writes behind it wait with
it. Capture writes are never held by this. Read-modify-writes issued are
counted in RMW_COUNT.

Capture's final half burst is written as a full line whose second half is
zero. When the record count ``H`` at the stop is odd, the oldest valid record
is therefore ``max(0, H + 1 - 2 * size)`` instead of ``max(0, H - 2 *
size)``, and ARM is refused with ``EPH_ERR_ARM_SIZE`` when ``pre_count + 1 +
post_count`` is above ``2 * size - 1``.

Host reads
~~~~~~~~~~

A host read from DRAM returns corrected data with OKAY. An R beat whose 256
bits hold an uncorrectable or poisoned codeword carries SLVERR. Its
uncorrectable and poisoned codewords come as read and its other codewords
corrected. The other R beat of the line is OKAY if its own codewords are. A
read served from a queued write is not checked and is OKAY. A burst with any
SLVERR beat is counted neither in HOST_READS nor in LAT_SUM, and
LAT_MAX ignores it.

With ``ECC_CTRL.check_enable`` clear, host reads return data as read with
OKAY and are neither counted nor logged. Read-modify-write and scrub reads are
always checked, counted and logged.

The decode adds one cycle to every read from DRAM. The bounds for a read
accepted in a power state become 56 cycles in power-down and 239 in
self-refresh.

Counts, logs and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

ECC_CORRECTED and ECC_UNCORRECTABLE count codewords, so one read can add up
to 16. A log takes the first codeword of its kind found while its valid bit
is low, and holds it until ECC_LOG_CLEAR clears it. An error found in the
cycle of the clearing write is taken. When several codewords are found
together, the first line in RD order wins, and within a line the lowest beat.
The log's source is 0 for a host read, 1 for a read-modify-write read and 2
for a scrub read, and its address is the burst address of the line.
IRQ_STATUS.ECC_UNCORRECTABLE is set when the uncorrectable log takes an
error. IRQ_STATUS.ECC_CORRECTED is set when ECC_CORRECTED reaches or passes
``ce_threshold``, once per crossing, and never while ``ce_threshold`` is 0.

Injection
~~~~~~~~~

When ECC_INJECT.arm is set, the first write whose data the block fetches in
a later cycle, whatever its source, carries the bits of ECC_INJECT_DATA and
ECC_INJECT.check inverted in beat ``ECC_INJECT.beat``, after its check bits
and any poison are applied. ``arm`` clears itself when that write's data has
been sent.

Scrubbing
~~~~~~~~~

While ``ECC_CTRL.scrub_enable`` is set and SCRUB_SIZE is not zero, the
block reads the lines from SCRUB_BASE to SCRUB_BASE + SCRUB_SIZE - 1 one at
a time and wraps to the base at the end, counting a pass in SCRUB_PASSES.
Lines start only while STATE.INIT_DONE is set, init is not running, no fill
runs and the DRAM is in neither power-down nor self-refresh. An enable set
earlier takes effect when they hold. A line starts SCRUB_INTERVAL cycles
after the previous one started, or when the previous one ends, whichever is
later. SCRUB_POS shows the line started last, also after it has ended, and
reads 0 until the first line after reset starts. ECC_STATUS.scrub_busy is
high from a line's start to its end, write-back included. LOAD_TIMING, and setting
``scrub_enable`` when it was clear, make the next line the base. A line
already started runs to its end.

A line with an unissued write is skipped. Otherwise it is read, and its
codewords are counted and logged. When it holds a correctable codeword, the
line is written back with every correctable codeword corrected, and every
uncorrectable codeword poisoned over its data as read. A write to the line
inserted after the scrub read and before the write-back cancels the
write-back. Scrub reads wait for read phases of host reads and never delay a
host read past the host read bound. A scrub read that has waited SCRUB_WAIT
cycles gets a read phase of its own when no host read waits, no capture write
to its bank index is queued, and, while capture runs, its bank index is not
the one that capture writes next.

Scrub accesses are not activity for power-down and self-refresh. The block
enters them when it would without the scrub, once an outstanding line has
ended, and scrubbing resumes after the exit. No line starts once the idle
count has reached ``idle_sr``, or ``idle_pd`` with no refresh owed, because
each new line would put the entry off again.

Fill
~~~~

CMD.FILL writes zero data with valid check bits over the scrub range. It is
accepted only while the capture state is Idle or Done, STATE.INIT_DONE is set,
init is not running and STATE.WRITES_BUSY is low, and is refused with
``EPH_ERR_LOCKED`` otherwise or with ``EPH_ERR_BUFFER`` when SCRUB_SIZE is 0.
ARM, LOAD_TIMING, RUN_INIT and FILL are refused with ``EPH_ERR_LOCKED`` while
a fill runs. ECC_STATUS.FILL_BUSY is high from the accepted command until
ECC_STATUS.FILL_DONE and IRQ_STATUS.FILL_DONE are set, after the last fill
write's data has been sent (Status timing). The order in which the fill
writes the lines of the range is free. Host accesses during a fill are
served, ordered with the fill writes by insert order.

The fill inserts its writes through the write queue insert port that
capture uses while armed, and the port alternates between the fill and AXI
writes when both wait. A fill write is inserted no earlier than the third
cycle after the previous fill write, whether or not host reads wait, and a
fill write that is due waits only for a free write queue entry and for its
turn on the port. While an entry is free the fill therefore inserts exactly
one write every 3 cycles after its first, and AXI writes that wait take the
other two cycles. This is capture's rate under the zero-loss load, one
burst every 3 cycles, which read phase admission charges for (Scheduling
rules). From the insert of the last fill write until its data has been
sent, no read phase is admitted, so the last fill writes drain in a write
phase.
Host reads keep the 1,024-cycle bound during a fill, with the exceptions
given under Scheduling rules for a read that reaches LateAge. No stream FIFO
reports pressure during a fill, because capture is disarmed.

With the reset values, no PHY update and no host writes, and with a host
that has an unblocked read waiting in every cycle, a fill of ``S`` lines
sets FILL_DONE within ``3.35 S + 570`` cycles of the FILL write's access
phase. Each W5 phase and each refresh at the refresh limit during the fill
can add up to 132 cycles to that bound.

Outcomes on one line
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Case
     - Outcome
   * - scrub reaches a line with an unissued write
     - the line is skipped
   * - capture, host or fill write to the line after the scrub read and
       before its write-back
     - no write-back, DRAM holds the newer write
   * - write to the line after the scrub write-back is queued
     - written after it, its bytes win
   * - host read while a scrub write-back to the line is queued
     - reads DRAM, corrected data, or SLVERR for an uncorrectable codeword
   * - scrub read and host read of the line outstanding together
     - both read DRAM, order free
   * - partial host write behind an older queued write to the line
     - its read follows that write's WR, and it merges over that write
   * - write to the line after a partial write
     - issues after the read-modify-write's WR
   * - host read after a partial write to the line
     - reads after the read-modify-write's WR and returns the merged line
   * - read-modify-write over an uncorrectable codeword that the chunk
       writes whole
     - fresh check bits, not counted
   * - read-modify-write over an uncorrectable codeword that the chunk does
       not write whole
     - written poisoned, later reads give SLVERR for that R beat
   * - capture stops with a held record
     - the final line is written full, second half zero
   * - FILL while a host write is queued
     - refused with ``EPH_ERR_LOCKED``
   * - RUN_INIT, ARM or LOAD_TIMING during a fill
     - refused with ``EPH_ERR_LOCKED``
   * - ``scrub_enable`` set before init is done
     - kept, scrubbing starts once STATE.INIT_DONE is set
   * - ``scrub_enable`` cleared, or LOAD_TIMING, with a line outstanding
     - the line ends normally, the next line is the base or none
   * - host write chunk to a line whose read-modify-write waits for its read
     - held with the AXI writes behind it until that WR
   * - scrubbing on an idle block
     - stops at power-down entry, resumes after the exit

Reset on the ECC build
~~~~~~~~~~~~~~~~~~~~~~

A reset also ends any scrub line, fill and read-modify-write without
completing it. Counters, logs, SCRUB_POS and the injection return to their
reset values, and the next scrub line after init is the base. A line whose
read-modify-write or fill write was cut off may hold any contents.

Two-rank build
--------------

The build option ``CFG.ranks`` = 2 (``EphCfgBuild`` with the macro
``EPH_RANKS_BUILD`` defined) drives two ranks of one subchannel, which share
the command and data buses and have a chip select each. Each rank is 8 GiB.
Everything in the sections above holds on the two-rank build, except where
this section says otherwise, and it combines with the ECC build. With
``ranks`` = 1 the block behaves as the one-rank build: rank 1 is never
selected and every burst past 8 GiB gets DECERR. At ``CFG.ranks`` = 1 the
ports and registers are exactly those of the sections above.

Rank bit
~~~~~~~~

The burst address ``b`` is byte address ``[33:6]``. The rank is ``b[27]``
XORed with ``parity(row & HASH_RANK)``, where ``row`` is ``b[26:11]`` as in
the address decode, and is 0 whenever ``ranks`` is 1. Bank group, column,
bank and row are decoded as on the one-rank block, and each rank has its own
32 banks. With HASH_RANK zero, bursts below 2^27 are in rank 0.

Commands
~~~~~~~~

Every command other than NOP selects at least one rank on ``dfi_cs``. ACT,
RD, WR, PRE, REFsb and MRR always select exactly one. The scheduler sends
REFab, PREab, PDE, PDX, SRE and SRX to one rank per slot, to each rank in
turn where both need them. Only an init table entry with rank 2 selects both
ranks in one slot, and it is never an ACT, PRE, RD, WR or MRR. A PREab or
REFab of one rank is never held back by column commands or open banks of
the other rank. The
CA bus rules hold across ranks: the slot after a two-clock command carries
NOP, and at most one column and one row command are issued in a cycle. The
PHY requests non-target termination of the other rank for every RD and WR
from the slot's command and chip selects, and the block drives no
termination signal.

Each rank keeps every timing parameter of the timing set for its own
commands. Between ranks, a column command follows a column command of the
other rank by at least:

.. list-table:: Rank-switch spacings, DRAM clocks
   :header-rows: 1
   :widths: 24 26 16 34

   * - Field
     - From, to
     - Reset value
     - Data bus gap at reset
   * - ``rank_rd_rd``
     - RD, RD of the other rank
     - 16
     - 8
   * - ``rank_wr_wr``
     - WR, WR of the other rank
     - 16
     - 8
   * - ``rank_rd_wr``
     - RD, WR of the other rank
     - 18
     - 8
   * - ``rank_wr_rd``
     - WR, RD of the other rank
     - 14
     - 8

Every command is placed in the earliest legal slot, as on the one-rank
block. ``rank_rd_rd`` and ``rank_wr_wr`` are met exactly when nothing else
constrains the second command, a lone read of one rank behind a read of
the other included. ``rank_rd_wr`` and ``rank_wr_rd`` occur only at a
switch between reading and writing, and they are minimums there, not exact
figures. With the reset set an isolated read hit measures 40 DRAM
clocks and an isolated read conflict 118 on either rank. Write data and read
enables follow the rules of the one-rank block, with ``dfi_wrdata_cs`` and
``dfi_rddata_cs`` naming the rank of each phase. Read data returns in RD
issue order across both ranks.

Refresh, power and init
~~~~~~~~~~~~~~~~~~~~~~~

Each rank is refreshed on its own account, with the rules of `Init, update
and refresh`_ applied per rank and bank index. The refresh intervals of the
two ranks are offset by half a tREFI: rank 0 falls due one tREFI after
init or SRX and rank 1 half a tREFI after it, and the postponement and
pull-in of each rank are counted from its own intervals. ``refresh_limit``
and ``REF_MAX_POSTPONE`` cover every rank and index. The device model checks
tRFC, tRFCsb, the round rule and the deadline per rank.

Both ranks enter and leave power-down and self-refresh together, each under
its own spacings, and a host read to either rank wakes both. Once one rank
has entered, the other enters too, and work that arrives in between is
served after both have exited. The power-down and self-refresh read bounds
become (tPD + 20 + tXP + tRCD + tCL + 8) / 4 + 24 and
(tCSR + 20 + tXS + tRCD + tCL + 8) / 4 + 24 cycles, 60 and 243 with the
reset set, and 61 and 244 when the build also has ECC. A PHY or controller
update stops commands to both ranks.

An init table entry plays its command to the ranks of its rank field, in its
one slot, as written. A played PREab or REFab to both ranks closes the banks
of both. With ``ranks`` = 1, RUN_INIT is refused while an entry to be played
names rank 1 or both ranks.

