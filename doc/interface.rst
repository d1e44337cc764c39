Seim-TG interface specification
===============================

Seim-TG is a four-port 25 Gb/s time-triggered Ethernet traffic generator. Each port replays a
cyclic emission calendar whose entries name streams, and every frame leaves on its 64-bit 25GMII
port in the 2.56 ns word that contains its scheduled time, stamped with the time of that word.
Background streams fill the wire between time-triggered frames. A host configures the block through
an AXI4-Lite slave and reads statistics and transmit timestamps through the same port.

This document specifies what is seen at the ports and registers of ``stg_top``. A reference model
written from it alone must predict the frames on each port, the register values and the responses.
Where the text says that an order is free, the model must accept either outcome.

Sizes and limits
----------------

The full build has the sizes below. The reduced build used for layout has one port, 512 streams and
1,024 entries per port, and is otherwise the same. The sizes of a build are readable in
``G_CFG_SIZE`` and ``G_CFG_PORTS``.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Item
     - Value
     - Unit
   * - Ports
     - 4
     -
   * - Streams
     - 4,096
     -
   * - Calendar entries per port and copy
     - 8,192
     -
   * - Templates
     - 512
     -
   * - Template header length
     - 0 to 128
     - bytes
   * - Field modifiers per template
     - 8
     -
   * - List values per modifier
     - 16
     -
   * - Background slots per port
     - 8
     -
   * - Cycle time
     - 1,000 to 1,000,000,000
     - ns
   * - Lookahead
     - 4,000
     - ns
   * - Frame length (descriptor)
     - 64 to 9,216
     - bytes
   * - Runt frame (injected)
     - 60
     - bytes
   * - Oversize frame (injected)
     - 9,600
     - bytes
   * - Staging per port, time-triggered and background each
     - 16,384
     - bytes
   * - Transmit timestamp FIFO
     - 512
     - entries
   * - Frequency adjustment
     - -500,000 to 500,000
     - ppb
   * - Launch latency (``LAUNCH_LATENCY``)
     - 4
     - core cycles
   * - Register response time in the core
     - 256
     - core cycles

Frame length counts the bytes from the destination address through the FCS. Preamble, start
character and gap are not part of it.

Ports
-----

The block has two clock domains. The core domain runs the datapath and the time base at the 25GMII
word rate. The host domain runs the AXI4-Lite slave. Each domain has its own active-low reset,
asserted asynchronously and released synchronously inside the block.

.. list-table:: Clocks, resets and PPS
   :header-rows: 1
   :widths: 20 10 15 55

   * - Port
     - Dir
     - Domain
     - Description
   * - ``clk_core``
     - in
     - core
     - 390.625 MHz (2.56 ns, one 25GMII word)
   * - ``rst_core_n``
     - in
     - async
     - Core reset, active low
   * - ``clk_host``
     - in
     - host
     - 100 MHz nominal, at least 75 MHz
   * - ``rst_host_n``
     - in
     - async
     - Host reset, active low
   * - ``pps_in``
     - in
     - async
     - Pulse per second input, rising edge captured
   * - ``pps_out``
     - out
     - core
     - Pulse per second output, aligned with the 25GMII words
   * - ``irq``
     - out
     - host
     - Level interrupt, active high

.. list-table:: AXI4-Lite slave (``clk_host``)
   :header-rows: 1
   :widths: 20 10 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1
     - Write address handshake
   * - ``s_axi_awaddr``
     - in
     - 22
     - Write byte address
   * - ``s_axi_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axi_wdata``
     - in
     - 32
     - Write data
   * - ``s_axi_wstrb``
     - in
     - 4
     - Byte strobes, must be ``4'hF``
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axi_bresp``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2)
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axi_araddr``
     - in
     - 22
     - Read byte address
   * - ``s_axi_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``s_axi_rdata``
     - out
     - 32
     - Read data, zero with ``SLVERR``
   * - ``s_axi_rresp``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2)

.. list-table:: 25GMII, one transmit and one receive per port (``clk_core``)
   :header-rows: 1
   :widths: 20 10 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``gmii_txd[p]``
     - out
     - 64
     - Data, byte lane j in bits [8j+7:8j], registered
   * - ``gmii_txc[p]``
     - out
     - 8
     - Control flags, bit j set marks a control character in lane j, registered
   * - ``gmii_rxd[p]``
     - in
     - 64
     - Receive data, byte lane j in bits [8j+7:8j]
   * - ``gmii_rxc[p]``
     - in
     - 8
     - Receive control flags, bit j set marks a control character in lane j

A frame on the 25GMII is one preamble word (``FB`` in lane 0, ``55`` in lanes 1 to 6, ``D5`` in
lane 7, ``txc`` = ``8'h01``), then the frame bytes with byte i of the frame in lane i mod 8, then
the terminate character ``FD`` in the lane after the last FCS byte, then idle characters ``07``.
Frames start only in lane 0. Between frames all lanes carry idle with their ``txc`` bits set. The
receive inputs take the same format, with starts in lane 0 or lane 4 (see `Receive analyzer`_).

Host interface
--------------

Transfers
~~~~~~~~~

Registers are 32 bits wide at word-aligned byte addresses. The slave is pipelined. It holds up to
eight accepted accesses that have not been answered, and returns write responses in the order of
the writes and read responses in the order of the reads. The write address and write data may
arrive in either order and in different cycles. A write is accepted when both its address and its
data have been taken.

Accesses are executed in the core one at a time. Writes are executed in the order in which they
were accepted, and so are reads. When a read and a write are both waiting, the order between them
is free, so a host that needs a read to observe a write waits for the write response first. A write
has taken effect when its response is returned.

The response is ``SLVERR``, and a write changes nothing, in each of these cases:

* a write whose ``s_axi_wstrb`` is not ``4'hF``;
* an address with bits [1:0] not zero;
* an address in no window, or at an offset of a window that names no register;
* an index past the size of the build (port, slot, stream, template or entry);
* a write to a read-only register;
* a write of a value that the register description refuses;
* a write to an administrative copy that a pending commit has locked (see `Commits`_);
* a write to a template whose busy bit (``M_TMPL_BUSY``) is set (see `Stream commit`_);
* an access still outstanding when the core domain enters reset;
* an access that no unit answers within the register response time.

Bits that a register description does not name are ignored on write and read as zero. Command bits
act on the write that sets them and read as zero.

Each access is answered within the register response time after it reaches the core, under any
traffic. Memories that the datapath and the host share give the datapath priority and leave the
host a slot within that time.

Resets
~~~~~~

While the host domain is in reset, and until the crossing between the two domains has
resynchronized after the later release, ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready``
are low. The crossing has resynchronized within 17 host cycles after the later release, and the
ready signals then rise unless the slave already holds eight accesses. The host domain sees a core
reset through synchronizers, so these signals fall on a host clock edge within three host cycles
after the core reset asserts, even when a short reset has already ended by then, and an access
taken in those cycles completes with ``SLVERR``. Any other access presented in the first host
cycle after a release is held by the host under the AXI4-Lite rules and completes normally once
the ready signals rise.

.. list-table:: Reset of one domain alone
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect
   * - Core
     - Core registers, commits and step sequences return to their reset values, and all
       counters read zero. All 25GMII ports go to idle at once, which can cut a frame short
       on the wire without a terminate character. Staged frames and queued requests are lost.
       Memories (calendar banks, descriptors, templates, layouts, modifier definitions and
       lists) are not cleared and hold undefined values until written. Accesses accepted
       and not yet answered complete with ``SLVERR``, except that any access the core answered
       before its reset may complete with that answer. The clock restarts at time zero. The
       receive side acts as on ``R_CLEAR``, and a receive port that leaves reset within a frame
       ignores the rest of it. A start character in lane 4 of the first word after the release
       is not seen.
   * - Host
     - Resets the AXI4-Lite slave, the crossing and the ``irq`` output. The host domain holds no
       programmable register, so the registers, memories and frames of the core domain are kept
       and traffic continues. A write accepted before the reset may or may not take effect, and
       its response is lost. ``irq`` is low during the reset and follows the interrupt status
       again after the release.

After a core reset the sequence number, build state and injection counters of each stream start
from their initial values (see `Frame building`_), all version bits are zero, no stream or template
is marked, and each calendar has an entry count of zero.

Time
----

Format and clock
~~~~~~~~~~~~~~~~

Time is PTP time with a 48-bit seconds field and a 32-bit nanoseconds field below 10^9. The clock
also keeps a 32-bit fraction of a nanosecond, so its exact value is ns + frac x 2^-32. The times
that the block compares, stores in a frame or reports as scheduled or launch times are exact times
rounded up to a whole nanosecond. For a word w this value is called the word time W(w). The clock
registers (``P_TIME_*``, ``P_EVENT_*`` and ``P_PPS_*``) show the exact time rounded down, with
``P_TIME_FRAC`` giving the fraction.

The clock holds the lead time TL, which is the exact time of the 25GMII word whose launch is
decided in the current core cycle. The increment is added once a core cycle. After a core reset TL
is zero, the increment is 2 ns + 0x8F5C28F6 x 2^-32 ns (2.56 ns, rounded up to the next fraction
unit) and the frequency adjustment is zero.

A word w contains time t when TL(w) <= t < TL(w+1). For a whole-nanosecond t this is the same as
W(w) <= t < W(w+1), so the rule can be checked on word times alone.

A word decided in core cycle c appears at the 25GMII pins in cycle c + 4 (``LAUNCH_LATENCY``). The
pin time is the exact time of the word at the pins, that is TL delayed by 4 cycles. ``P_TIME_*``,
PPS-in and ``pps_out`` work on the pin time.

Frequency adjustment
~~~~~~~~~~~~~~~~~~~~

A write of a signed ppb value to ``P_ADJ_PPB`` sets the increment, in units of 2^-32 ns, to::

    increment = 0x2_8F5C28F6 + ((ppb * 47223664829) >>> 32)

with a 68-bit signed product and an arithmetic shift, so the result is rounded toward minus
infinity. A value with an absolute value above 500,000 is refused with ``SLVERR``. The new
increment takes effect at one word and the previous adjustment is replaced, not added to. Over the
allowed range the increment lies between 0x2_8F08461F and 0x2_8FB00BCC, below 41/16 ns, which the
guard band relies on.

``P_INC_NS`` and ``P_INC_FRAC`` can also be written directly. Each write replaces that half of the
increment and is an increment change of its own. A write that would put the increment outside the
range above answers ``SLVERR``, so the ns half can only be 2.

Setting and stepping
~~~~~~~~~~~~~~~~~~~~

A set (``P_CTRL.SET``) loads the time in ``P_SET_*`` with a fraction of zero. A step
(``P_CTRL.STEP``) adds the offset in ``P_STEP_*`` to the time, or subtracts it when
``P_CTRL.STEP_NEG`` is set in the same write, and leaves the fraction unchanged. Either takes
effect at one word w, so that TL(w) is the loaded time or TL(w-1) plus the increment plus the
signed offset. Both are time steps and start the step sequence described in `Time step`_. A step
must not make the time negative.

A set, step or increment change is applied within 8 core cycles of its write, while ``P_STATUS``
bit 0 is set. During that time a write that would start another one, and a write to ``P_SET_*``,
``P_STEP_*``, ``P_INC_*`` or ``P_ADJ_PPB``, answers ``SLVERR`` and changes nothing. A ``P_CTRL``
write that sets both ``SET`` and ``STEP`` answers ``SLVERR``. ``LATCH`` may be combined with either
and latches the pin time of the cycle of the write, before the set or step applies. Every
``P_CTRL`` write loads ``PPS_EN`` from bit 8, so command writes carry the current setting.

Event latch
~~~~~~~~~~~

Each set, step and increment change latches the time of its event word in ``P_EVENT_*`` and
increments ``P_EVENT_COUNT``. For a set or a step the event word is the first word with the new
time. For an increment change it is the first word w for which TL(w+1) - TL(w) is the new
increment. With the reset values and this record, the time of each word can be rebuilt, fraction
included. The record changes only when an event is applied, so software reads ``P_EVENT_COUNT``
before and after the time registers and reads again when it changed. ``P_PPS_COUNT`` is used in the
same way.

PPS
~~~

``pps_out`` changes with the 25GMII word at the pins. While ``P_CTRL.PPS_EN`` is set it is high in
each word whose pin time, rounded down, has a nanoseconds field below 100,000,000, so it rises in
the first word that starts at or after each whole second. A rising edge on ``pps_in`` is captured
in ``P_PPS_*`` as the pin time of the word at the pins in the core cycle in which the edge was
first sampled, the synchronizer delay being taken out. Because ``pps_in`` is asynchronous the
capture may fall one word later. ``P_PPS_COUNT`` counts captures.

Register map
------------

Conventions
~~~~~~~~~~~

Addresses are byte addresses. A time is written as three registers, ``SEC_HI`` holding seconds
[47:32] in bits [15:0], ``SEC_LO`` holding seconds [31:0] and ``NS`` holding nanoseconds in bits
[31:0], unless a table names fewer. A write of 10^9 or more to ``P_SET_NS`` or ``P_STEP_NS`` answers
``SLVERR``, and so does a write to ``G_STRM_CHANGE_NS`` or ``G_CAL_CHANGE_NS`` whose bits [29:0] are
10^9 or more. The calendar base time is checked when its commit is requested. Other times (entry
offsets, start and stop times) are not checked and compare as the 80-bit number {seconds,
nanoseconds}. A 64-bit counter is two registers, the low word at the lower address.

The windows that hold configuration memories show the administrative copy only, and the operational
copy has no address. After a commit completes, the administrative calendar bank, descriptor and
template copies hold the contents they replaced, not a copy of the new ones, so software that
changes part of a calendar, descriptor or template writes it again in full before the next commit.
The calendar parameter registers (``C_ADMIN_*``) are single registers copied at the swap and keep
the values written.

.. list-table:: Windows
   :header-rows: 1
   :widths: 18 14 14 54

   * - Window
     - Base
     - Size
     - Contents
   * - Global
     - 0x00_0000
     - 0x1000
     - Identification, interrupt, commits
   * - Clock
     - 0x00_1000
     - 0x1000
     - Time, set, step, adjustment, events, PPS
   * - Calendar control
     - 0x00_2000
     - 0x0400
     - Per port at stride 0x100
   * - Background
     - 0x00_3000
     - 0x0400
     - Per port at stride 0x100, per slot at stride 0x10
   * - Port statistics
     - 0x00_4000
     - 0x0800
     - Per port at stride 0x100, snapshot at 0x400
   * - Timestamp FIFO
     - 0x00_5000
     - 0x0100
     - Head entry and pop
   * - Stream control
     - 0x00_6000
     - 0x0100
     - Marks for the stream commit, template busy bits
   * - Layout
     - 0x01_0000
     - 0x8000
     - Per template at stride 0x40
   * - Modifier definitions
     - 0x02_0000
     - 0x1_0000
     - Per template at stride 0x80, per modifier at stride 0x10
   * - Template bytes
     - 0x03_0000
     - 0x1_0000
     - Per template at stride 0x80
   * - Descriptors
     - 0x04_0000
     - 0x4_0000
     - Per stream at stride 0x40
   * - Calendar banks
     - 0x08_0000
     - 0x4_0000
     - Per port at stride 0x1_0000, per entry at stride 0x8
   * - Stream statistics
     - 0x0C_0000
     - 0x4_0000
     - Per stream at stride 0x40
   * - Lists
     - 0x10_0000
     - 0x4_0000
     - Per template at stride 0x200, per modifier at stride 0x40
   * - Receive
     - 0x00_7000
     - 0x1000
     - Per port at stride 0x100, shared registers at 0x800
   * - Receive stream statistics
     - 0x18_0000
     - 0x8_0000
     - Per stream at stride 0x80
   * - Capture replay
     - 0x00_8000
     - 0x1000
     - Per port at stride 0x100, shared register at 0x800

Global
~~~~~~

Calendar commit registers of port p are at 0x100 + 0x20 x p.

.. list-table::
   :header-rows: 1
   :widths: 10 22 12 8 12 36

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``G_ID``
     - [31:0]
     - RO
     - 0x5354_4731
     - Block identifier
   * - 0x004
     - ``G_VERSION``
     - [31:0]
     - RO
     - 0x0001_0200
     - Version, major in [31:16] and minor in [15:8]
   * - 0x008
     - ``G_CFG_SIZE``
     - [15:0]
     - RO
     - build
     - Streams
   * -
     -
     - [31:16]
     - RO
     - build
     - Calendar entries per port
   * - 0x00C
     - ``G_CFG_PORTS``
     - [15:0]
     - RO
     - build
     - Templates
   * -
     -
     - [23:16]
     - RO
     - build
     - Background slots per port
   * -
     -
     - [31:24]
     - RO
     - build
     - Ports
   * - 0x010
     - ``G_IRQ_STATUS``
     - [23:0]
     - W1C
     - 0
     - Interrupt status, see `Interrupt`_
   * - 0x014
     - ``G_IRQ_ENABLE``
     - [23:0]
     - RW
     - 0
     - Interrupt enable, same bits
   * - 0x018
     - ``G_SCRATCH``
     - [31:0]
     - RW
     - 0
     - No effect
   * - 0x020
     - ``G_STRM_CHANGE_SEC_HI``
     - [15:0]
     - RW
     - 0
     - Stream change time T
   * - 0x024
     - ``G_STRM_CHANGE_SEC_LO``
     - [31:0]
     - RW
     - 0
     -
   * - 0x028
     - ``G_STRM_CHANGE_NS``
     - [29:0]
     - RW
     - 0
     -
   * - 0x02C
     - ``G_STRM_COMMIT``
     - [0]
     - CMD
     - 0
     - Writing 1 requests a stream commit at T
   * - 0x030
     - ``G_STRM_STATUS``
     - [1:0]
     - RO
     - 0
     - Commit state
   * -
     -
     - [6:4]
     - RO
     - 0
     - Refusal reason
   * -
     -
     - [8]
     - RO
     - 0
     - Commit pending
   * - 0x100
     - ``G_CAL_CHANGE_SEC_HI``
     - [15:0]
     - RW
     - 0
     - Calendar change time C of the port
   * - 0x104
     - ``G_CAL_CHANGE_SEC_LO``
     - [31:0]
     - RW
     - 0
     -
   * - 0x108
     - ``G_CAL_CHANGE_NS``
     - [29:0]
     - RW
     - 0
     -
   * - 0x10C
     - ``G_CAL_COMMIT``
     - [0]
     - CMD
     - 0
     - Writing 1 requests a calendar commit at C
   * - 0x110
     - ``G_CAL_STATUS``
     - [1:0]
     - RO
     - 0
     - Commit state
   * -
     -
     - [6:4]
     - RO
     - 0
     - Refusal reason
   * -
     -
     - [8]
     - RO
     - 0
     - Commit pending

.. list-table:: Commit state and reason
   :header-rows: 1
   :widths: 15 20 65

   * - Field
     - Value
     - Meaning
   * - state
     - 0 (``CS_IDLE``)
     - No commit requested since reset
   * -
     - 1 (``CS_PENDING``)
     - Accepted and not yet done
   * -
     - 2 (``CS_DONE``)
     - Done
   * -
     - 3 (``CS_REFUSED``)
     - The latest request was refused
   * - reason
     - 0 (``CR_NONE``)
     - None
   * -
     - 1 (``CR_TIME``)
     - Time, the change time is below the lead time plus the lookahead
   * -
     - 2 (``CR_BUSY``)
     - Busy, a commit of the same kind is pending
   * -
     - 3 (``CR_PARAM``)
     - Parameter, the administrative calendar parameters are out of range
   * -
     - 4 (``CR_REPLAY``)
     - Replay, the port's replay is armed, running or draining and the administrative count is
       not 0 (calendar commits only)

The state shows the outcome of the latest request, or done when the pending commit completes, and
the reason is that of the latest refusal, cleared by an accepted request or a completion. Bit 8
shows whether a commit is pending, so a request refused as busy leaves the state at refused and bit
8 set until the pending commit completes. A write of 0 to bit 0 of a commit register does nothing.

Clock
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 8 14 40

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``P_CTRL``
     - [0]
     - CMD
     - 0
     - ``LATCH``, latch the pin time into ``P_TIME_*``
   * -
     -
     - [1]
     - CMD
     - 0
     - ``SET``, load ``P_SET_*``
   * -
     -
     - [2]
     - CMD
     - 0
     - ``STEP``, add ``P_STEP_*``
   * -
     -
     - [3]
     - CMD
     - 0
     - ``STEP_NEG``, subtract instead, with ``STEP``
   * -
     -
     - [8]
     - RW
     - 0
     - ``PPS_EN``, enable ``pps_out``
   * - 0x004
     - ``P_TIME_SEC_HI``
     - [15:0]
     - RO
     - 0
     - Latched pin time, rounded down
   * - 0x008
     - ``P_TIME_SEC_LO``
     - [31:0]
     - RO
     - 0
     -
   * - 0x00C
     - ``P_TIME_NS``
     - [29:0]
     - RO
     - 0
     - Nanoseconds, rounded down
   * - 0x010
     - ``P_TIME_FRAC``
     - [31:0]
     - RO
     - 0
     - Fraction in units of 2^-32 ns
   * - 0x014 to 0x01C
     - ``P_SET_SEC_HI``, ``_SEC_LO``, ``_NS``
     - time
     - RW
     - 0
     - Time loaded by ``SET``
   * - 0x020 to 0x028
     - ``P_STEP_SEC_HI``, ``_SEC_LO``, ``_NS``
     - time
     - RW
     - 0
     - Offset magnitude for ``STEP``
   * - 0x030
     - ``P_INC_NS``
     - [7:0]
     - RW
     - 2
     - Increment, nanoseconds
   * - 0x034
     - ``P_INC_FRAC``
     - [31:0]
     - RW
     - 0x8F5C_28F6
     - Increment, fraction
   * - 0x038
     - ``P_ADJ_PPB``
     - [31:0]
     - RW
     - 0
     - Signed adjustment in ppb
   * - 0x040 to 0x048
     - ``P_EVENT_SEC_HI``, ``_SEC_LO``, ``_NS``
     - time
     - RO
     - 0
     - Time of the last event word
   * - 0x04C
     - ``P_EVENT_COUNT``
     - [31:0]
     - RO
     - 0
     - Events since reset
   * - 0x050 to 0x058
     - ``P_PPS_SEC_HI``, ``_SEC_LO``, ``_NS``
     - time
     - RO
     - 0
     - Pin time of the last PPS-in capture
   * - 0x05C
     - ``P_PPS_COUNT``
     - [31:0]
     - RO
     - 0
     - Captures since reset
   * - 0x060
     - ``P_LAUNCH_LATENCY``
     - [7:0]
     - RO
     - 4
     - ``LAUNCH_LATENCY`` in core cycles
   * - 0x064
     - ``P_STATUS``
     - [0]
     - RO
     - 0
     - A set, step or increment change is being applied
   * -
     -
     - [7:4]
     - RO
     - 0
     - Time-line epoch, incremented by each set or step (see `Time-line epoch`_)

The write rules of this window are given under `Setting and stepping`_.

Calendar control
~~~~~~~~~~~~~~~~

Registers of port p are at 0x00_2000 + 0x100 x p.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 8 8 42

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x00 to 0x08
     - ``C_ADMIN_BASE_SEC_HI``, ``_SEC_LO``, ``_NS``
     - time
     - RW
     - 0
     - Administrative base time
   * - 0x0C
     - ``C_ADMIN_CYCLE_NS``
     - [31:0]
     - RW
     - 0
     - Administrative cycle time in ns
   * - 0x10
     - ``C_ADMIN_COUNT``
     - [31:0]
     - RW
     - 0
     - Administrative entry count
   * - 0x20 to 0x28
     - ``C_OPER_BASE_SEC_HI``, ``_SEC_LO``, ``_NS``
     - time
     - RO
     - 0
     - Base time of the operational calendar (see `Calendar commit`_)
   * - 0x2C
     - ``C_OPER_CYCLE_NS``
     - [29:0]
     - RO
     - 0
     - Its cycle time
   * - 0x30
     - ``C_OPER_COUNT``
     - [13:0]
     - RO
     - 0
     - Its entry count, zero when no calendar runs
   * - 0x40
     - ``C_STATE``
     - [0]
     - RO
     - 0
     - A calendar is running
   * -
     -
     - [1]
     - RO
     - 0
     - Physical bank being emitted
   * -
     -
     - [5:4]
     - RO
     - 0
     - Commit phase: 0 none, 1 computing S, 2 S known and the old calendar emitting, 3 the new
       calendar emitting and done not yet reached
   * - 0x44 to 0x4C
     - ``C_SWAP_SEC_HI``, ``_SEC_LO``, ``_NS``
     - time
     - RO
     - 0
     - Swap instant S of the latest accepted commit, valid once ``C_STATE`` has left phase 1

The base time, cycle time and entry count are checked when the commit is requested, not on write.
``C_ADMIN_*`` writes answer ``SLVERR`` while a commit of the port is pending.

Calendar banks
~~~~~~~~~~~~~~

Entry e of port p is at 0x08_0000 + 0x1_0000 x p + 8 x e. Reads and writes reach the administrative
bank. The contents are undefined after a core reset.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 8 56

   * - Offset
     - Register
     - Bits
     - Access
     - Meaning
   * - 0x0
     - ``E_OFFSET_NS``
     - [31:0]
     - RW
     - Offset from the cycle start in ns
   * - 0x4
     - ``E_STREAM``
     - [11:0]
     - RW
     - Stream number, a value not below the number of streams is refused

Background
~~~~~~~~~~

Slot k of port p is at 0x00_3000 + 0x100 x p + 0x10 x k. Slot registers are live, not double
copied. A write applies from the next request of the slot, and to admission and frame starts from
the next word.

.. list-table::
   :header-rows: 1
   :widths: 10 12 10 8 8 52

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x0
     - ``B_CTRL``
     - [0]
     - RW
     - 0
     - ``EN``, slot enabled
   * -
     -
     - [1]
     - RW
     - 0
     - ``GAP_MODE``, 0 token bucket, 1 random gap
   * -
     -
     - [27:16]
     - RW
     - 0
     - Stream number, a value not below the number of streams is refused
   * - 0x4
     - ``B_RATE``
     - [15:0]
     - RW
     - 0
     - Bytes added to the bucket every 64 core cycles (``BG_RATE_CYCLES``)
   * - 0x8
     - ``B_DEPTH``
     - [23:0]
     - RW
     - 0
     - Bucket depth in bytes
   * - 0xC
     - ``B_GAP``
     - [15:0]
     - RW
     - 0
     - Minimum idle bytes before each frame
   * -
     -
     - [31:16]
     - RW
     - 0
     - Maximum idle bytes before each frame

Port statistics
~~~~~~~~~~~~~~~

Counters of port p are at 0x00_4000 + 0x100 x p. Each is 64 bits and read-only.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Offset
     - Counter
     - Counts
   * - 0x00
     - ``S_FRAMES``
     - Frames sent, both classes
   * - 0x08
     - ``S_BYTES``
     - Bytes of the frames sent, by frame length
   * - 0x10
     - ``S_LATE``
     - Time-triggered frames sent late
   * - 0x18
     - ``S_FLUSHED``
     - Time-triggered frames flushed by a time step, and background frames flushed at the head of
       their buffer
   * - 0x20
     - ``S_BE_FRAMES``
     - Background frames sent
   * - 0x28
     - ``S_SKIPPED``
     - Calendar entries skipped because their offset is not below the cycle time
   * - 0x30
     - ``S_DROPPED``
     - Requests dropped by the request check
   * - 0x38
     - ``S_TS_OVERFLOW``
     - Timestamp entries lost because the FIFO was full
   * - 0x40
     - ``S_RP_FRAMES``
     - Replay frames sent
   * - 0x48
     - ``S_RP_BYTES``
     - Bytes of the replay frames sent, by frame length
   * - 0x50
     - ``S_RP_LATE``
     - Replay frames sent late
   * - 0x58
     - ``S_RP_FLUSHED``
     - Replay frames flushed by a time step

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 8 50

   * - Offset
     - Register
     - Bits
     - Access
     - Meaning
   * - 0x400
     - ``S_SNAPSHOT``
     - any
     - CMD
     - Any write takes a snapshot of the per-stream counters
   * - 0x404
     - ``S_SNAPSHOT_STATUS``
     - [15:0]
     - RO
     - Snapshots taken since reset, wrapping

Timestamp FIFO
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 12 10 8 60

   * - Offset
     - Register
     - Bits
     - Access
     - Meaning
   * - 0x00
     - ``T_STATUS``
     - [9:0]
     - RO
     - Entries held, 0 to 512
   * - 0x04
     - ``T_POP``
     - any
     - CMD
     - Any write removes the head entry, ``SLVERR`` when empty
   * - 0x08
     - ``T_ID``
     - [11:0]
     - RO
     - Stream of the head entry
   * -
     -
     - [17:16]
     - RO
     - Port
   * -
     -
     - [30]
     - RO
     - Replay frame, with the stream field 0 and the tag in ``T_SEQ``
   * -
     -
     - [31]
     - RO
     - Late flag
   * - 0x0C
     - ``T_SEQ``
     - [31:0]
     - RO
     - Sequence number carried by the frame
   * - 0x10 to 0x18
     - ``T_SEC_HI``, ``T_SEC_LO``, ``T_NS``
     - time
     - RO
     - Launch time stamped in the frame

Head registers read zero when the FIFO is empty.

Stream control
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 8 54

   * - Offset
     - Register
     - Bits
     - Access
     - Meaning
   * - 0x00
     - ``M_MARK_STREAM``
     - [11:0]
     - CMD
     - Mark a stream for the next stream commit
   * - 0x04
     - ``M_MARK_TEMPLATE``
     - [8:0]
     - CMD
     - Mark a template for the next stream commit
   * - 0x08
     - ``M_MARK_CLEAR``
     - any
     - CMD
     - Clear all marks
   * - 0x0C
     - ``M_MARK_COUNT``
     - [15:0]
     - RO
     - Marked streams
   * -
     -
     - [31:16]
     - RO
     - Marked templates
   * - 0x10
     - ``M_TMPL_BUSY_ANY``
     - [15:0]
     - RO
     - Bit k set when any bit of ``M_TMPL_BUSY[k]`` is set
   * - 0x80 + 4k
     - ``M_TMPL_BUSY[k]``
     - [31:0]
     - RO
     - Bit j set while writes to template 32k + j are refused (k = 0 to 15)

Marking a stream or template that is already marked changes nothing. An ``M_TMPL_BUSY`` word past
the templates of the build answers ``SLVERR``, and bits of templates past the build read as zero.
The busy bits are described in `Stream commit`_.

Descriptors
~~~~~~~~~~~

The descriptor of stream s is at 0x04_0000 + 0x40 x s. Contents are undefined after a core reset.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Offset
     - Register
     - Bits
     - Meaning
   * - 0x00
     - ``D_CTRL``
     - [0]
     - ``EN``, stream enabled
   * -
     -
     - [1]
     - ``BE``, 1 background, 0 time-triggered
   * -
     -
     - [5:4]
     - Port, a port past the build is accepted, and the stream sends nothing
   * -
     -
     - [8]
     - ``TS``, push a timestamp entry for each frame sent
   * -
     -
     - [24:16]
     - Template number
   * - 0x04
     - ``D_LEN_MODE``
     - [1:0]
     - 0 fixed, 1 incrementing, 2 random, 3 refused
   * - 0x08
     - ``D_LEN_MIN``
     - [13:0]
     - Minimum length, 64 to 9,216, others refused
   * - 0x0C
     - ``D_LEN_MAX``
     - [13:0]
     - Maximum length, 64 to 9,216, others refused
   * - 0x10
     - ``D_PAY_MODE``
     - [2:0]
     - 0 PRBS-7, 1 PRBS-15, 2 PRBS-23, 3 PRBS-31, 4 incrementing byte, 5 fixed word, 6 and 7
       refused
   * - 0x14
     - ``D_PAY_WORD``
     - [31:0]
     - Fixed payload word
   * - 0x18 to 0x20
     - ``D_START_SEC_HI``, ``_SEC_LO``, ``_NS``
     - time
     - Start time
   * - 0x24 to 0x2C
     - ``D_STOP_SEC_HI``, ``_SEC_LO``, ``_NS``
     - time
     - Stop time, all zero for no stop
   * - 0x30
     - ``D_INJ_CTRL``
     - [2:0]
     - 0 none, 1 bad FCS, 2 runt, 3 oversize, 4 skipped sequence, 5 to 7 refused
   * - 0x34
     - ``D_INJ_N``
     - [15:0]
     - Inject every Nth frame, zero refused
   * - 0x38
     - ``D_INJ_COUNT``
     - [15:0]
     - Number of injections, zero for no limit

Descriptor registers are read and write. A refused value answers ``SLVERR`` and changes nothing.

Layout
~~~~~~

The layout of template t is at 0x01_0000 + 0x40 x t.

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 66

   * - Offset
     - Register
     - Bits
     - Meaning
   * - 0x00
     - ``L_LAYOUT``
     - [7:0]
     - ``hdr_len``, header bytes 0 to 128, others refused
   * -
     -
     - [15:8]
     - ``ipv4_off``, IPv4 header offset, even, 0 to 126
   * -
     -
     - [23:16]
     - ``udp_off``, UDP header offset, even, 0 to 126
   * -
     -
     - [31:24]
     - ``sig_off``, signature offset, even, 0 to 126
   * - 0x04
     - ``L_FLAGS``
     - [0]
     - ``IPV4``, write the IPv4 total length and header checksum
   * -
     -
     - [1]
     - ``UDP_LEN``, write the UDP length
   * -
     -
     - [2]
     - ``UDP_CSUM``, write the UDP checksum
   * -
     -
     - [3]
     - ``SIG``, place the signature
   * - 0x10 + 4k
     - ``L_MOD_POS[k]``
     - [6:0]
     - Byte offset of modifier k (k = 0 to 7)
   * -
     -
     - [9:8]
     - Field width minus one, in bytes
   * -
     -
     - [15]
     - ``EN``, modifier enabled

An ``L_LAYOUT`` write with an odd ``ipv4_off``, ``udp_off`` or ``sig_off``, or one above 127, is
refused. Modifier offsets may be odd.

Modifier definitions and lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Modifier k of template t is at 0x02_0000 + 0x80 x t + 0x10 x k. List value i of modifier k of
template t is at 0x10_0000 + 0x200 x t + 0x40 x k + 4 x i (i = 0 to 15).

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 70

   * - Offset
     - Register
     - Bits
     - Meaning
   * - 0x0
     - ``F_OP``
     - [2:0]
     - 0 none, 1 increment, 2 decrement, 3 random, 4 list, 5 to 7 refused
   * -
     -
     - [11:8]
     - Index of the last list value
   * - 0x4
     - ``F_STEP``
     - [31:0]
     - Step of increment and decrement
   * - 0x8
     - ``F_MIN``
     - [31:0]
     - Minimum value
   * - 0xC
     - ``F_MAX``
     - [31:0]
     - Maximum value

Template bytes
~~~~~~~~~~~~~~

Word w (0 to 31) of template t is at 0x03_0000 + 0x80 x t + 4 x w and holds header bytes 4w to
4w+3, byte 4w in bits [7:0]. Header byte i is frame byte i.

Stream statistics
~~~~~~~~~~~~~~~~~

Counters of stream s are at 0x0C_0000 + 0x40 x s. Each is 64 bits and read-only.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Offset
     - Counter
     - Counts
   * - 0x00
     - ``SS_FRAMES``
     - Frames sent
   * - 0x08
     - ``SS_BYTES``
     - Bytes of the frames sent
   * - 0x10
     - ``SS_LATE``
     - Frames sent late
   * - 0x18
     - ``SS_FLUSHED``
     - Frames flushed by a time step, or at the head of the background buffer

Receive control and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Registers of receive port p are at 0x00_7000 + 0x100 x p. The shared registers of the receive
analyzer are at 0x00_7800. Counters are 64 bits, read-only and read live.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 8 12 38

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x00
     - ``R_CTRL``
     - [0]
     - RW
     - 0
     - ``EN``, the port analyzes frames whose start character arrives while it is set
   * - 0x04 + 4 x k
     - ``R_SIG_OFFk`` (k = 0 to 3)
     - [7:0]
     - RW
     - 0
     - Byte offset of signature candidate k in the frame, even. An odd value answers ``SLVERR``.
   * -
     -
     - [15]
     - RW
     - 0
     - Candidate k is enabled
   * - 0x14
     - ``R_MAX_LEN``
     - [13:0]
     - RW
     - 9,216
     - Longest good frame in bytes, 64 to 16,383. Other values answer ``SLVERR``.
   * - 0x18
     - ``R_LAT_MAX``
     - [31:0]
     - RW
     - 999,999,999
     - Largest plausible latency in ns
   * - 0x40
     - ``R_GOOD_FRAMES``
     - [63:0]
     - RO
     - 0
     - Good frames
   * - 0x48
     - ``R_GOOD_BYTES``
     - [63:0]
     - RO
     - 0
     - Bytes of the good frames
   * - 0x50
     - ``R_FCS_ERRORS``
     - [63:0]
     - RO
     - 0
     - Frames whose only fault is the FCS
   * - 0x58
     - ``R_RUNTS``
     - [63:0]
     - RO
     - 0
     - Frames shorter than 64 bytes
   * - 0x60
     - ``R_OVERSIZE``
     - [63:0]
     - RO
     - 0
     - Frames longer than ``R_MAX_LEN``
   * - 0x68
     - ``R_CODE_ERRORS``
     - [63:0]
     - RO
     - 0
     - Frames cut by a control character other than terminate
   * - 0x70
     - ``R_PREAMBLE_ERRORS``
     - [63:0]
     - RO
     - 0
     - Frames with a wrong preamble or start-of-frame delimiter
   * - 0x78
     - ``R_NO_SIGNATURE``
     - [63:0]
     - RO
     - 0
     - Good frames without a valid signature
   * - 0x80
     - ``R_NO_LATENCY``
     - [63:0]
     - RO
     - 0
     - Good frames with a valid signature of the previous epoch, excluded from latency

.. list-table:: Shared receive registers
   :header-rows: 1
   :widths: 10 22 10 8 12 38

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x800
     - ``R_CLEAR``
     - any
     - CMD
     -
     - Any write clears every receive counter and per-stream figure (see `Snapshot and clear`_)
   * - 0x804
     - ``R_STATUS``
     - [0]
     - W1C
     - 0
     - ``OVERFLOW``, a record was lost because its queue was full. The design never sets it.
   * - 0x808
     - ``R_CLEAR_COUNT``
     - [15:0]
     - RO
     - 0
     - Clears taken since reset, wrapping
   * - 0x80C
     - ``R_OVERFLOWS``
     - [31:0]
     - RO
     - 0
     - Records lost because their queue was full, wrapping, cleared by ``R_CLEAR``

A 64-bit receive counter or figure is read low word first. A read of the low word returns bits
[31:0] and holds bits [63:32] of the same value. A read of a high word returns the held word when
the most recent low-word read of either receive window was of the same counter, and the current
high word otherwise. ``RS_LAT_MIN`` and ``RS_LAT_MAX`` are 32-bit registers, and a read of them is
not a low-word read. Offsets of a port's 0x100 bytes that name no register, and the registers of
ports past the build, answer ``SLVERR``.

Receive stream statistics
~~~~~~~~~~~~~~~~~~~~~~~~~

Figures of stream s are at 0x18_0000 + 0x80 x s. They are read-only and return the values at the
latest snapshot (see `Receive analyzer`_). Offsets not listed answer ``SLVERR``.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Figure
     - Bits
     - Meaning
   * - 0x00
     - ``RS_FRAMES``
     - [63:0]
     - Records applied
   * - 0x08
     - ``RS_BYTES``
     - [63:0]
     - Sum of their frame lengths
   * - 0x10
     - ``RS_LATE``
     - [63:0]
     - Records with the late flag set
   * - 0x18
     - ``RS_LOST``
     - [63:0]
     - Sequence numbers missing
   * - 0x20
     - ``RS_REORDERED``
     - [63:0]
     - Records that filled a hole inside the window
   * - 0x28
     - ``RS_DUPLICATE``
     - [63:0]
     - Records whose number had already arrived inside the window
   * - 0x30
     - ``RS_BEYOND``
     - [63:0]
     - Records older than the window or below the first number received
   * - 0x38
     - ``RS_LAT_MIN``
     - [31:0]
     - Smallest valid latency in ns, zero while ``RS_LAT_COUNT`` is zero
   * - 0x3C
     - ``RS_LAT_MAX``
     - [31:0]
     - Largest valid latency in ns, zero while ``RS_LAT_COUNT`` is zero
   * - 0x40
     - ``RS_LAT_SUM``
     - [63:0]
     - Sum of the valid latencies in ns
   * - 0x48
     - ``RS_LAT_COUNT``
     - [63:0]
     - Records with a valid latency
   * - 0x50
     - ``RS_JITTER``
     - [35:0]
     - J16, sixteen times the interarrival jitter in ns, bits [63:36] zero

Calendars
---------

Each port runs one calendar, defined by its operational base time B, cycle time CT, entry count n
and n entries, each an offset o and a stream number. Cycle k starts at B + k x CT, and entry i of
that cycle is scheduled at B + k x CT + o_i. The engine walks the entries in table order and emits
entry i as a request when its scheduled time is below W plus the lookahead, where W is the word
time of the word being decided. After the last entry it continues with cycle k + 1. The engine
emits at most one entry a core cycle and starts at most one calendar cycle every three core cycles,
so a calendar of one or two entries gives one or two requests every three core cycles. It stalls,
losing nothing, when its request queue is full. An entry count of zero is an idle calendar and
emits nothing.

An entry whose offset is not below CT is skipped. It counts once in ``S_SKIPPED`` for each cycle in
which it is passed, when the start of the following cycle comes within the lookahead, and is not
counted when that start is at or after the swap instant of a pending commit.

Entries must be sorted by offset, and the hardware does not check this. An unsorted calendar is
emitted in table order and its out-of-order frames leave late, but it also fails an assertion of
the design, so tests program sorted calendars only.

Requests of all ports pass one request stage, which takes one request a core cycle over all ports,
and one job stage, which makes one frame job every two core cycles over all ports. Within a port
time-triggered requests go before background requests, and ports are served round robin. A
configuration that asks for more requests than this falls behind. Its frames then leave late, in
order, and none is lost.

The request stage drops a request, counting it in ``S_DROPPED`` of the requesting port, when its
stream is disabled, belongs to another port, has the other class, or is outside its start and stop
times. A time-triggered request passes when start <= scheduled time < stop. A background request
passes when start <= W < stop, with W the word time at the request stage. A stop time of zero means
no stop.

Commits
-------

Calendar commit
~~~~~~~~~~~~~~~

A write of 1 to ``G_CAL_COMMIT`` of port p requests that the administrative calendar of the port
(``C_ADMIN_*`` and the administrative bank) replace the operational one at change time C
(``G_CAL_CHANGE_*``). The request is refused, and nothing changes, when one of these holds, the
reason being the first in this order:

#. a calendar commit of the port is pending (busy);
#. C is below W plus the lookahead at the word in which the request reaches the core (time);
#. the administrative cycle time is outside 1,000 to 10^9 ns, the base nanoseconds are 10^9 or
   more, or the entry count exceeds the entries of the build (parameter);
#. the port's replay is armed, running or draining and the administrative entry count is not 0
   (replay).

An accepted commit sets the state to pending, locks the administrative calendar and computes the
swap instant S, the first cycle boundary of the new calendar at or after C. The boundaries of a
calendar are B + k x CT for k >= 0, so::

    S = B_new                               when B_new >= C
    S = C + ((B_new - C) mod CT_new)        otherwise

with the remainder taken in 0 to CT_new - 1.

The engine emits old entries scheduled below S, then switches to the new calendar with its first
cycle starting at S. Old entries at or after S are not emitted. Until S is known the engine emits
no old entry at or after C. Every frame scheduled before S is therefore built from the old calendar
and every frame at or after S from the new one.

The commit is done in the first word whose word time is after S. A step stops the port's emission
from its event word until the engine has anchored the calendar in force at A, which follows the end
of the port's rewind (see `Time step`_). When the first word after S falls in that interval, the
commit is done in the word in which emission restarts instead. The state then becomes done,
``IRQ_CAL_DONE`` of the port is raised, and the administrative registers and bank unlock. The bank
then holds the retired entries. From acceptance until done, writes to ``C_ADMIN_*`` and to the
port's calendar bank answer ``SLVERR``.

``C_OPER_*`` change when the lookahead reaches the first old entry at or after S, or as soon as S is
known when the old calendar is idle. That entry can lie up to one old cycle after S, so they can
still show the old calendar while the new one is emitted, in phase 3 of ``C_STATE`` and after the
commit is done. After a commit of an empty calendar, a replay arm of the port is therefore refused
for the calendar (reason 2) until they change. While emission is stopped by a step they change only
in the event word, when a swapped calendar is switched back. A new calendar put in force at the
restart shows in the word in which emission restarts, together with the done of its commit.

Stream commit
~~~~~~~~~~~~~

Streams and templates are changed by marking them (``M_MARK_STREAM``, ``M_MARK_TEMPLATE``) and
requesting a stream commit with change time T (``G_STRM_CHANGE_*``, ``G_STRM_COMMIT``). Each stream
and template has a version bit that selects its operational copy. The request is refused when a
stream commit is pending (busy) or when T is below W plus the lookahead at receipt (time). A commit
with nothing marked is accepted and completes like any other. Marks are kept after a refusal.

From acceptance, a frame of a marked stream uses the stream's new descriptor, and a frame whose
template is marked uses the new template (bytes, layout, modifier definitions and lists), when its
scheduled time is at or after T for a time-triggered frame, or when W at the request stage is at or
after T for a background frame. Other frames use the old copies. A background request of a marked
stream is dropped and counted in ``S_DROPPED`` when W is below T and W plus the lookahead is at or
after T, if the new descriptor is enabled and makes the stream time-triggered or moves it to another
port. When W is at or after T, a background request of a marked stream whose old descriptor is
enabled and time-triggered on port p is dropped and counted in the same way while a time-triggered
frame scheduled below T waits to start on port p. A request taken up to four words after that
frame starts can still be dropped. The stream's last frames of the old copy are then
built before the first frame of the new copy. Sequence numbers follow that build order. Background
frames of the old copy that are already built are not renumbered, are flushed only by a
background flush of their port (`Background flush`_), and can leave
after frames of the new copy for as long as the port's background buffer holds them. A
time-triggered frame of the old copy on one port can likewise leave after frames of the new copy
on another port when it is late.

The commit is done when all of these hold:

* every port's calendar has emitted its entries scheduled below T, an idle calendar counting as
  past T;
* no time-triggered request scheduled below T is left in a request queue or the request stage;
* no time-triggered frame scheduled below T waits to start on any port;
* W is at or after T.

The marked version bits then flip, the marks clear, the state becomes done and ``IRQ_STRM_DONE`` is
raised. From acceptance until done, these writes answer ``SLVERR``:

* a write to the descriptor of a marked stream;
* a write to the template bytes, layout, modifier definitions or lists of a marked template;
* a write to ``M_MARK_STREAM``, ``M_MARK_TEMPLATE`` or ``M_MARK_CLEAR``.

Writes to the descriptors of streams and to the templates that are not marked are accepted while
the commit is pending, under the other rules of this section. They change only the administrative
copy, which the pending commit neither uses nor flips, so the pending commit and its frames are not
affected. The contents written are put in force by the first later commit that marks that stream
or template. After done the host may rewrite the retired copies of the marked streams and
templates.

A frame job keeps the template copy that it was made from, so the flip does not change it, but a
rewrite of that copy would. Writes to a template's retired copy (template bytes, layout, modifier
definitions and lists) therefore answer ``SLVERR`` while a frame job made from that copy has not
yet been read by its lane. A background job can wait in the pool for as long as it fits no
window of its port (`Background traffic`_), and in its lane for as long as the guard band holds
its port's background buffer full. Software that must rewrite a template can wait for its
busy bit instead of retrying.

The busy bit of template t (bit t mod 32 of ``M_TMPL_BUSY[t / 32]``) is set while one of these
holds:

* t is marked and a stream commit is pending;
* a frame job made from the retired copy of t has not been read by its lane.

A write to the template bytes, layout, modifier definitions or lists of t answers ``SLVERR``
exactly when the busy bit of t is set in the cycle in which the write reaches the core, and a read
of ``M_TMPL_BUSY`` returns the bits of the cycle in which it reaches the core. The bit clears by the
second core cycle after the lane reads the last job made from the retired copy, and in the cycle in
which the marks clear at done when the retired copy holds no job. A bit that is clear sets again
only when a stream commit that marks the template is accepted, so software that reads a bit as
clear and then writes that template, with no such commit request between, is never refused for it.

The first frame of a marked stream built from its new descriptor restarts the stream's build state
and injection counters from their initial values, even if the descriptor did not change. A commit
does not restart sequence numbers. Deleting a stream is a stream commit that clears its ``EN`` bit.
Its frames scheduled below T were built before and still leave.

Frame building
--------------

A frame job takes its descriptor and template copies as chosen above, and the stream's dynamic
state. The lane writes frame bytes 0 to L-5 for a frame of length L, and the egress appends the
FCS.

Sequence number
~~~~~~~~~~~~~~~

Each stream has a 32-bit sequence counter, zero after a core reset. A frame carries the counter
value and the counter advances by one. The counter wraps at 2^32. A flushed frame gives its number
back (`Time step`_, `Background flush`_), so a number is missing at the receiver only where a
commit has moved the stream and a flush then leaves a gap.

Length
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Length of successive frames
   * - Fixed
     - ``D_LEN_MIN``
   * - Incrementing
     - Starts at ``D_LEN_MIN`` and rises by one each frame, returning to ``D_LEN_MIN`` after
       ``D_LEN_MAX``
   * - Random
     - One draw from the length random source in [``D_LEN_MIN``, ``D_LEN_MAX``]

When ``D_LEN_MAX`` is below ``D_LEN_MIN`` all frames are ``D_LEN_MIN`` long. Runt and oversize
injection replace the length of the frame they hit, and the length state advances as for a normal
frame. The length keeps one word per stream, the next length when incrementing and the random state
when random, and a frame of the other mode takes the word as its own state under the rules for
modifiers.

Random source
~~~~~~~~~~~~~

Each random use keeps a 32-bit xorshift state x. A draw steps the state once::

    x ^= x << 13;  x ^= x >> 17;  x ^= x << 5;

and uses the new x. A draw in [lo, hi] returns lo + ((x * (hi - lo + 1)) >> 32) with a 64-bit
product, where hi - lo + 1 may be 2^32. A draw with hi below lo returns lo. The initial state of
modifier k (0 to 7) of stream s is 0x2545F491 ^ {s, k[3:0]}, and that of the length uses k = 8. The
background slots of port p share one random source, whose initial state is 0x2545F491 ^ p.

Payload
~~~~~~~

The payload generator runs over frame byte positions 0 to L-5. The header and fields are then
written over the first bytes, so the payload of the frame starts at byte ``hdr_len``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Byte at position i
   * - PRBS-n
     - Bits 8i to 8i+7 of the generator output, bit 8i in bit 0
   * - Incrementing byte
     - i mod 256
   * - Fixed word
     - ``D_PAY_WORD`` bits [8(i mod 4)+7 : 8(i mod 4)]

The PRBS generators are Fibonacci registers for x^n + x^m + 1 with (n, m) = (7, 6), (15, 14), (23,
18) and (31, 28). Each step computes new = s[n-1] ^ s[m-1], shifts s = {s[n-2:0], new} and outputs
new. Output bit k is the payload bit k. The initial state is all ones in the low n bits. A stream
saves the state after 8 x (L-4) steps for its next frame, so the PRBS sequence runs on from frame
to frame. The saved state belongs to the order of the frame that saved it, and a frame of another
order starts from the initial state.

Field modifiers
~~~~~~~~~~~~~~~

A modifier k is written when ``L_MOD_POS[k].EN`` is set. Its value v is written as its low width
bytes, most significant first, at the byte offset of ``L_MOD_POS[k]``. With ``F_OP`` none the value
is zero, so a slot that is not used must have ``EN`` clear. Each stream keeps one 32-bit word per
modifier. It holds the value that the next frame carries for increment and decrement, the next
index for list, and the state x of the random source for random.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Operation
     - Value of successive frames
   * - Increment
     - Starts at ``F_MIN``. The next value is v + ``F_STEP``, or ``F_MIN`` when that exceeds
       ``F_MAX`` or overflows 32 bits.
   * - Decrement
     - Starts at ``F_MAX``. The next value is v - ``F_STEP``, or ``F_MAX`` when that is below
       ``F_MIN`` or underflows.
   * - Random
     - One draw from the modifier's random source in [``F_MIN``, ``F_MAX``]
   * - List
     - Index starts at 0, the frame carries list value i, and the index advances to i + 1,
       or 0 after the last index

For increment and decrement modifiers a stored value outside [``F_MIN``, ``F_MAX``], and for list
modifiers an index past the last index, restarts from the initial value, which can happen when a
template commit changes the definition of a running stream. A template commit that changes the
operation of a modifier leaves its word as it is, and the new operation takes the word as its own
state under these rules. A random state of zero, which xorshift never leaves, is replaced by the
modifier's initial state before the draw. When ``F_MIN`` exceeds ``F_MAX``, increment and random
modifiers carry ``F_MIN`` in each frame and decrement modifiers carry ``F_MAX``, and increment and
decrement words are left at that value.

Build state
~~~~~~~~~~~

Length, modifier values, random states and the PRBS state form the build state of a stream. It
takes its initial values at the first frame after a core reset and at the first frame built from a
newly committed descriptor. It is not rewound by a time step.

Order of writes
~~~~~~~~~~~~~~~

The bytes of a frame are formed in this order, a later step overwriting an earlier one:

#. payload over bytes 0 to L-5;
#. template header bytes 0 to ``hdr_len`` - 1;
#. modifier fields, k = 0 to 7;
#. with ``IPV4``, the total length L - 4 - ``ipv4_off`` at ``ipv4_off`` + 2;
#. with ``UDP_LEN``, the UDP length L - 4 - ``udp_off`` at ``udp_off`` + 4;
#. with ``SIG``, the signature placeholders;
#. with ``IPV4``, the IPv4 header checksum;
#. with ``UDP_CSUM``, the UDP checksum;
#. at the egress, the launch time, the late flag and the compensation word.

All multi-byte fields are big-endian. Bytes of any step that fall at or past byte L-4 are not sent,
and the frame keeps its length and a valid FCS. The host keeps the IPv4 checksum field outside
bytes ``udp_off`` to L-5 and the UDP checksum field outside the 20-byte IPv4 header.

A short descriptor length or a runt can end the frame inside the header, a checksummed header or
the signature. Such a frame is built by the same steps, and only bytes 0 to L-5 are sent. The
checksums then count every byte at or past L-4 as zero (see `Checksums`_), and the egress patches
only the signature bytes that are sent (see `Signature`_).

Checksums
~~~~~~~~~

The IPv4 header checksum covers the 20 bytes at ``ipv4_off`` (IHL 5 only), with its checksum field
at offset 10 of the IPv4 header taken as zero. The UDP checksum covers the pseudo-header (source
and destination addresses at offsets 12 and 16 of the IPv4 header, a zero byte, the protocol byte
at offset 9 of the IPv4 header, and the UDP length field as it stands in the frame) and bytes
``udp_off`` to L-5, with the checksum field at offset 6 of the UDP header taken as zero and an odd
last byte padded with zero. A computed UDP checksum of 0x0000 is sent as 0xFFFF. Both use the bytes
as they stand after step 6 above, with the time and compensation words zero. A byte of either sum
that lies at or past byte L-4, pseudo-header bytes included, counts as zero, and a checksum field
that lies there is not sent.

Signature
~~~~~~~~~

The signature is 20 bytes at ``sig_off``. It may extend past ``hdr_len`` over payload bytes.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bytes
     - Field
     - Content
   * - 0 to 1
     - flags
     - Bit 15 late, bit 14 background, bit 13 timestamp flag, bits [7:4] time-line epoch, bits
       [3:0] 0x5, others zero
   * - 2 to 3
     - stream
     - Stream number
   * - 4 to 7
     - sequence
     - Sequence number carried
   * - 8 to 13
     - seconds
     - Launch time, seconds [47:0]
   * - 14 to 17
     - nanoseconds
     - Launch time, nanoseconds
   * - 18 to 19
     - compensation
     - Checksum compensation word

The builder writes the flags with the late bit and the epoch clear, the stream and the sequence
number, and zeros in the time and compensation fields. The egress writes the word time of the
frame's preamble word as the launch time and the time-line epoch of that word (see `Time-line
epoch`_) into the flags, sets the late bit of a late frame and writes the compensation word::

    comp = ~(t0 +' t1 +' t2 +' t3 +' t4 +' (late ? 0x8000 : 0) +' (epoch << 4))

where +' is the 16-bit one's complement sum and t0 to t4 are the five big-endian 16-bit words of
the launch time. The one's complement sum of the frame's 16-bit words is then unchanged, so the UDP
checksum sent earlier stays valid. The FCS covers the patched frame.

When the signature reaches past byte L-5, the bytes of it that lie at or past L-4 are not sent.
The egress still writes the sent bytes as above and computes the compensation word from all five
time words, the late flag and the epoch, whether they are sent or not. The UDP checksum of such a frame is
therefore valid only when the signature is sent whole or not at all.

Error injection
~~~~~~~~~~~~~~~

Injection is counted per stream. With ``D_INJ_CTRL`` not none, frames N, 2N, 3N and so on (N =
``D_INJ_N``) are injected, counting the frames built since the counters started, until
``D_INJ_COUNT`` frames have been injected, or without limit when the count is zero. The counters
start at zero after a core reset and at the first frame built from a newly committed descriptor,
and a time step rewinds them with the sequence number.

A step can flush the frame that restarted the counters of a descriptor copy. The next frame built
from that copy then restarts them from zero again, whatever values the rewind restored, and takes
its sequence number from the rewind as usual. The first frame of a new copy that is sent therefore
always starts the injection schedule of that copy, and frames of the old copy built after the step
continue from the restored values.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Effect on the injected frame
   * - Bad FCS
     - The FCS is sent inverted
   * - Runt
     - Length 60
   * - Oversize
     - Length 9,600
   * - Skipped sequence
     - The frame carries the counter plus one and the counter advances by two, so one number is
       missing from the stream

A runt cuts the header and signature as described under `Order of writes`_. Counters count injected
frames with their actual length.

Launch
------

Wire timing
~~~~~~~~~~~

A frame of length L takes the preamble word and L bytes, then a gap of G bytes that begins with
the terminate character and ends before the next start character. 8 + L + G is a multiple of 8.
The port keeps a deficit idle count D in 0 to 7, zero after reset, and D below is its value at the
end of the frame.
After a time-triggered frame the smallest allowed gap is the smallest such G with G >= D + 5, and
after a background frame it is the smallest such G with G >= D + 12. When the next frame starts
after an actual gap G', D becomes max(0, D + 12 - G'). The average gap of back-to-back frames is 12
bytes, and D is zero after the gap of a background frame.

Time-triggered frames
~~~~~~~~~~~~~~~~~~~~~

Time-triggered frames of a port leave in the order their requests were emitted. The head frame
starts in word w when its scheduled time is below W(w+1) and the wire allows a frame to start in w.
It is on time when its scheduled time is at or after W(w), and then leaves in the word that
contains its scheduled time. Otherwise it is late. A late frame leaves as soon as the wire frees,
with the late bit set in its signature, and counts in ``S_LATE`` and ``SS_LATE``. Lateness does not
cause a frame to be dropped or reordered.

A frame that runs past a cycle boundary delays the entries after it, which leave late. A frequency
adjustment that makes a cycle shorter than its frames does the same and needs no flush.

Background frames
~~~~~~~~~~~~~~~~~

Background jobs of a port wait in a pool of sixteen, two places for each slot, until their slot
admits them under `Background traffic`_, and their frames are built in the order the jobs left the
pool. Frames of one stream are built in the order their jobs were made, and so in sequence-number
order, and so are the frames of one slot. Frames of different slots or streams may be built in
another order. The head background frame starts in word w only when no time-triggered frame is due
in w, the wire allows it, the guard band allows it, and the random gap of its slot has passed if
the slot is enabled in random gap mode at that time. Background frames are not flagged late.

The guard band lets a background frame of length L start in word w only when the next
time-triggered frame of the port has a scheduled time t with::

    W(w) + ceil(41 * N / 16) <= t,   N = floor((L + 34) / 8)

N is the largest number of words the frame and its following gap can take, and 41/16 ns bounds the
word time over the adjustment range. The next time-triggered frame is the earliest one staged,
being built, queued or not yet emitted by the calendar. With no such frame, any background frame
fits. If t is below W(w), no background frame starts.

A background frame is considered only after it has been at the head of its buffer for three core
cycles. The frame's end is evaluated two words ahead of w with an allowance of 6 ns for those two
words, so a frame that meets it with less than 1 ns to spare can be held back. A model therefore
checks the start words of background frames against these rules and does not predict them.

A frame that cannot start waits at the head of its buffer. When the head fits no window of the
port, the port's background frames are flushed (`Background flush`_).

Background flush
~~~~~~~~~~~~~~~~

A background flush of a port starts in either of these cases:

* The head background frame has been at the head for three core cycles, the guard band does not let
  it start, its guard band duration D = ceil(41 x N / 16) plus 2 ns exceeds the port's window
  maximum M (`Background traffic`_), M is not learning, and no step sequence of the port runs. The
  decision is taken on the guard band and M of the word before.
* A write to ``B_CTRL`` clears ``EN`` of a slot of the port, or names another stream, while the slot
  has requests outstanding.

While the flush runs, the port starts no background frame and its slots make no request. Every
background frame of the port that has been built or is being built and has not started is flushed,
and every job in the port's pool, and every job of a request still outstanding, is discarded
without being built. A flushed frame or discarded job is not sent. It counts once in ``S_FLUSHED``
of its port and ``SS_FLUSHED`` of its stream and pushes no timestamp entry. The frames at the head
are flushed only while no step sequence of the port runs.

The sequence number and injection counters of each stream with a flushed frame or discarded job are
rewound to the values the oldest of them started from, as after a time step, so the next frame of
the stream carries that number and no number is missing at the receiver. The length, modifier,
random and PRBS state are not rewound, and the next frame continues from the last frame built.
A flushed frame or discarded job gives its number back only if background jobs of this port took
every number from its own up to the stream's counter, a skipped number counting as taken and a
number already given back as not taken. Otherwise, because a commit has moved the stream to
another port or to the time-triggered class, its number is a gap, never sent, the counters are
kept, and it counts like any flushed frame. A background flush holds no request of
another port and no time-triggered request. The
tokens that the discarded jobs took from their buckets are not returned.

The flush ends when the port has no background frame or job left, no request outstanding, and its
rewinds have been applied. The slots then make requests again. Starting a flush again while it runs
changes nothing.

Background traffic
------------------

Each port has eight background slots. A slot names a stream of the background class on the same
port, whose requests are otherwise dropped and counted, and paces it by a token bucket or by a
random gap. A request is outstanding from the cycle the slot makes it until its job leaves the
port's pool or the request is dropped. Each slot has two places of its own in the pool, and each
outstanding request holds one of them. An enabled slot is eligible for a request when it has fewer
than two requests outstanding and, in token bucket mode, its bucket is not negative. Eligible slots
of a port are served round robin. The pool never overflows, and jobs that wait in it take no place
of another slot, whether their slot is enabled or not.

Window maximum
   The port samples the windows between its time-triggered frames. After each start of a frame
   that is not background, in the first word f in which the wire allows a start, it takes the
   window t - W(f), in ns, where t is the next time-triggered frame as the guard band takes it in
   word f. The sample is 8,191 ns when no time-triggered frame is in sight, and larger windows
   count as 8,191. No sample is taken in the event word of a step or while a step holds the
   calendar. The window maximum M is the largest sample of the current period and of the period
   before it, or 8,191 ns while no time-triggered frame is in sight. A period lasts
   ceil(13 x C / 32) core cycles, where C is the cycle time in ns of the calendar the port runs, or
   1,625 core cycles while it runs none, and 2^32 - 1 ns counts as C while the port replays. A
   period is longer than one calendar cycle over the whole adjustment range, so M holds every
   window of a calendar that has run for a period. The next period starts when the current one has
   lasted the length in force and holds a sample. A period with no sample goes on until its first
   sample, which it takes, and ends in the next cycle.

Window floor
   The samples are also taken in groups of four, in the order they are taken, and a group that
   completes in the cycle in which a period ends belongs to the next period. The window floor m
   is the smaller of M and the smallest group maximum among the groups completed in the current
   period and in the period before it. It is zero while no group has completed in either and
   while the port replays, and 8,191 ns while no time-triggered frame is in sight. Every seven
   windows in a row therefore hold one of at least m, and a frame with D + 2 <= m starts within
   seven windows of reaching the head. A group that a step, a change of C or a switch of
   calendar interrupts is started again.

   After a core reset, when C changes, and when the port switches to another calendar (a swap, a
   start, a stop, or the return to the old calendar when a step's restart undoes a switch), M and
   m start again from zero. A
   calendar switch reaches the walk a lookahead before its frames reach the wire, so after a
   switch no sample is taken for 1,625 core cycles. After a step M keeps its samples. In each case the period stops,
   the next one starts with the first sample that follows, and M is learning until that period
   has ended. No background flush starts from the head while M is learning, nor in the two words
   after.

Admission
   A job leaves the pool only when its slot admits it. Slot s admits its oldest job in the pool, of
   length L, in word w when one of these holds:

   * It fits the window in sight: B + D + 14 <= t - W and Q + D + 14 <= min(t - W, 4,000), with
     t and W of word w - 3.
   * It fits the window floor: D + 2 <= m, with m of word w - 1, which holds the samples taken up
     to word w - 5, and Q + D + 14 <= min(4,000, t - W + m), with t and W of word w - 4 and m of
     word w - 2.

   and all of these hold:

   * If s is enabled in random gap mode, its gap is drawn, no frame of s has left the pool without
     starting or being flushed or discarded, and the rest of its gap, L + 20 + g less 8 bytes for each word
     counted under Random gap below, is at most 8 x (19 + ceil(L / 16)) bytes.
   * No job left the pool in word w - 1, and neither w nor w - 1 is the event word of a step.

   D is the guard band's duration of the frame, ceil(41 x floor((L + 34) / 8) / 16). B is its
   build time, ceil(41 x (19 + ceil(L / 16)) / 16), the time from admission to a frame ready at the
   head of its buffer when the lane is free. Q is the sum of D over the background frames that
   have left the pool and have neither started nor been flushed or discarded, plus ceil(41 x R / 16) for the R
   words of the frame last started on the port, time-triggered or background, and its gap that
   are still to come on the wire, zero once the wire allows another start. Q and the rest of the
   gap are those of word w - 1, in which a frame that started in word s counts in R from word
   s + 2 on and a background frame counts in the sum of D until then. With no time-triggered frame
   in sight, t - W counts as 8,191 ns. The 14 ns allow for the age of t and W and for the guard
   band's own allowance, and the 2 ns for the guard band's allowance beyond D.

   While a background flush of the port runs, the jobs in the pool leave it without admission,
   in the order of the pool, to be discarded.

   A frame admitted by the window floor waits at the head for at most seven windows of the calendar
   it was admitted under, and the frames behind it wait with it. A frame admitted just before the
   port switches to another calendar can wait until M has learnt the new calendar, and is then
   sent or flushed. A job of an enabled slot that fits neither the window in sight nor the
   window floor waits in the pool. It holds back the later jobs of its slot, and of its stream in
   another slot, and its template stays busy, until it fits or a background flush discards it.
   Other slots are not held back.

Token bucket
   The bucket is a signed byte count, zero after a core reset. Slot k gains ``B_RATE`` bytes in
   each core cycle in which a free-running cycle count, zero at reset, equals k modulo 64, and is
   then limited to ``B_DEPTH``. Refills continue while the slot is disabled, so a slot that is
   enabled again starts with a full bucket. When a job of the slot is made, its frame length is
   subtracted, and a refill due in that cycle is applied one cycle later. A dropped request costs
   nothing. With two requests outstanding the bucket can reach minus twice the oversize length
   (-19,200 bytes). The slot reaches its rate only when ``B_DEPTH`` is at least ``B_RATE`` plus its
   longest frame.

Mode change
   A request keeps the pacing mode in force when it was made, and jobs of requests made in random
   gap mode are not charged to the bucket. After a write changes ``GAP_MODE``, the slot makes no
   request until its requests made in the other mode are no longer outstanding. Admission and the
   start of a frame follow the mode in force when they are checked.

Random gap
   The slot draws a gap g from the port's background random source in [``B_GAP`` min, ``B_GAP``
   max], or takes the minimum when the maximum is below it. It draws while it is enabled in this
   mode, after every write to its registers and after every start of one of its own frames. A
   cause of a draw that comes while the slot's previous draw is still waiting or being made takes
   no draw of its own. When several slots need a draw at once, the lowest-numbered slot draws
   first. A disabled slot makes no draw, and its frames that are already built or in the pool start
   without a gap, as do those of a slot no longer in random gap mode.

   The gap of the slot has passed in word w when at least ceil((L + 20 + g) / 8) words have passed
   since the start word of its previous frame of length L, whatever other frames use the wire in
   between. After a write to its registers the count restarts from the word of the write with
   L + 20 taken as 0. When a start and a write fall in one word, the start counts. The 20 bytes are
   the preamble and the smallest interframe gap, so a slot alone on the wire leaves about g idle
   bytes beyond the smallest gap.

Time step
---------

A set or step starts one step sequence on each port. A later step restarts the sequences. In the
event word each port stops starting time-triggered frames, and its calendar stops emitting and
discards the requests it has queued. A frame already on the wire completes.

Each time-triggered frame of the port that has been built or is being built but has not started is
flushed. It counts once in ``S_FLUSHED`` and ``SS_FLUSHED`` and is not sent. Requests still in the
calendar's queue are discarded without being counted, and a request that has left the queue counts
as a frame being built. Its job is still made and advances the build state. The flushed count
therefore lies between the number of frames staged at the event word and the number of entries
emitted and not sent, depending on how far the requests had advanced.

A flushed frame whose number is at or below the launch mark of its stream becomes a gap. The launch
mark is the highest number carried by a frame of the stream that started on the wire after the
last core reset and before the event word, where number a is above number b when (a - b) mod 2^32
lies in 1 to 2^31 - 1. A gap counts in ``S_FLUSHED`` and ``SS_FLUSHED`` like any flushed frame,
and its number is never sent. A frame with a skipped sequence number is compared by the number it
carries. Until the first frame of a stream starts, the stream has no launch mark and none of its
flushed frames is a gap. Gaps occur
only when a commit has moved a stream to another port, so that later numbers left on the new port
while an older frame of the old copy was late.

The commit rules also keep the classes of a stream apart in its numbers. No background frame of a
stream is built while a time-triggered frame of its old copy waits to start below the change time,
nor while the rewinds of a step are applied. A frame that a step flushes therefore carries a number
above that of every background frame of its stream that started, and above that of every frame
that started before the latest background frame of the stream was built. Only the time-triggered
starts since that frame was built can make a flushed frame a gap, and a model may record those
alone.

The sequence number and injection counters of each stream with flushed frames that are not gaps are
rewound to the values the oldest of those frames started from, so the next frame of the stream
carries the number of that frame and the injection schedule runs as if those frames had not been
built. A stream whose flushed frames are all gaps keeps its counters. No number is therefore sent
twice. The length, modifier, random and PRBS state are not rewound, and the next frame continues
from the last frame built. The restart of the injection counters at a new descriptor copy is kept
across a step, as described in `Error injection`_.

A time step flushes no background frame, and they keep leaving under the guard band. While the step sequence of
any port runs, and while the time-triggered rewinds of any port are being applied, which can go on after the
sequences have ended, no background request and no time-triggered request of the new time line
enters the request stage. Background building pauses, and the requests wait in their calendars and
slots.

When the rewind of a port ends, at word time W_r, the engine restarts at A, which is W_r plus the
lookahead. The calendar in force at A (the old one if a pending swap instant S is after A, the new
one otherwise) starts at its first cycle boundary at or after A, and a pending swap after A happens
as usual. A pending calendar commit whose engine had already switched to the new calendar before
the step is switched back, and stays pending. A commit that is done is not undone. The step
sequence of each port ends within 2,000 core cycles after the event word, and ``IRQ_STEP_DONE`` is
raised when all have ended. No time-triggered frame leaves between the event word and A.

Statistics
----------

The block counts a launched frame in the counters of its port and stream from its launch, and at the
latest 1 us after its last word leaves the pins. A frame flushed by a time step updates them
within 1 us after the end of its port's rewind, and a frame flushed or a job discarded by a
background flush within 1 us of its flush or discard. Counters wrap at 2^64.

Per-stream counter reads return the values at the latest snapshot. A write to ``S_SNAPSHOT`` takes
a snapshot of all per-stream counters at one instant, and a core reset counts as a snapshot of
zeros. Per-port counters are read live. Each launch or flush event is wholly in a snapshot or
wholly out of it. Taking a snapshot is immediate and may be repeated at any time.

A 64-bit counter is read low word first. A read of the low word returns bits [31:0] and holds bits
[63:32] of the same value. A read of a high word returns the held word when the most recent
low-word read of either statistics window was of the same counter, and the current high word
otherwise.

Timestamp FIFO
--------------

Each frame sent of a stream with ``D_CTRL.TS`` set pushes one entry {port, stream, sequence
carried, launch time, late} when it is launched. Entries of one port keep launch order, and the
order between ports launched within a few cycles of each other is free. When the FIFO holds 512
entries a new entry is dropped and counted in ``S_TS_OVERFLOW`` of its port. Flushed frames push
nothing.

Receive analyzer
----------------

Each port has a receive side that analyzes the frames arriving on ``gmii_rxd[p]`` and
``gmii_rxc[p]``. It checks every frame, finds the signature that a Seim-TG generator wrote into it,
and keeps per-port counters and per-stream figures of frames, bytes, loss, reordering,
duplicates, latency and jitter. The receive inputs are in the core clock domain, so the
physical coding sublayer outside matches rates by adding or deleting idles.

Reception
~~~~~~~~~

A frame begins with the start character ``FB`` (``rxc`` bit set) in lane 0 or lane 4 while
``R_CTRL.EN`` is set. A start character in any other lane, and any character outside a frame
other than a start, is ignored. After the start character the port reads the frame's characters
in lane order, continuing in lane 0 of the next word. The first seven are the preamble positions,
which must hold ``55`` six times and then ``D5``, all data characters. The characters after them
are the frame bytes, byte 0 first. The frame ends at the first control character after the start
character. A terminate ``FD`` ends it normally, and any other control character (idle, error
``FE`` or start) cuts it. The length L is the number of frame bytes before that character. A
frame that reaches 16,384 frame bytes without a control character ends there. The port then drops
the next control character, whatever it is, and ignores every character up to the next start
character in lane 0 or lane 4, which may be in lane 4 of the word of the dropped character when
that character was in lanes 0 to 3.

After a frame ends, the rest of its word is ignored, except that a start character in lane 4 of
a word whose lanes 0 to 3 held the terminate begins the next frame. After a frame cut by another
control character, the rest of that word is ignored, a start in lane 4 included. So a terminate and the next
start can share one word, and any gap, even one shorter than the five bytes that a 25GMII
transmitter keeps, is decoded.

Every frame counts in exactly one per-port counter, the first of these that applies:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Frame
   * - ``R_PREAMBLE_ERRORS``
     - A preamble position holds another value or a control character, or the frame ended
       within the preamble positions
   * - ``R_CODE_ERRORS``
     - Cut by a control character other than terminate
   * - ``R_OVERSIZE``
     - L is above ``R_MAX_LEN``, including frames ended at 16,384 bytes
   * - ``R_RUNTS``
     - L is below 64
   * - ``R_FCS_ERRORS``
     - The last four frame bytes are not the CRC-32 of the others, least significant byte first
   * - ``R_GOOD_FRAMES``
     - None of the above, also adding L to ``R_GOOD_BYTES``

``R_CTRL.EN``, ``R_SIG_OFFk``, ``R_MAX_LEN`` and ``R_LAT_MAX`` are taken in the word of a
frame's start character, or in the next word for a start in lane 4. A write to them while a frame
arrives applies from a later frame. Bits [31:14] of a ``R_MAX_LEN`` write are ignored like every
unnamed bit, and the value of bits [13:0] must lie in the range.

Signature check
~~~~~~~~~~~~~~~

Each good frame is searched for a signature (see `Signature`_ for its fields). Each enabled
candidate k gives an offset o_k, and the 20 bytes at o_k pass when all of these hold:

* they lie in bytes 0 to L-5, that is o_k + 20 <= L - 4;
* flags bits [3:0] are 0x5 and bits [12:8] are zero;
* the stream number is below the number of streams of the build;
* the nanoseconds field of the launch time is below 10^9;
* the compensation word equals ``~(t0 +' t1 +' t2 +' t3 +' t4 +' (late ? 0x8000 : 0) +' (e << 4))``,
  where e is the epoch in flags bits [7:4] and late is flags bit 15;
* the launch time is plausible for the frame's arrival, as below.

The arrival time A of a frame is the word time of the word in which its start character arrived
at the receive pins, with the epoch of that word's time line (see `Time-line epoch`_). This is
measured exactly as the launch time of a transmitted frame is stamped, so a transmit port wired
straight to a receive port gives a latency of exactly 0 ns, for a start in lane 0 or lane 4. With
e the signature's epoch and E the epoch of A, the launch time X is plausible when:

* e equals E, and A - X is 0 to ``R_LAT_MAX`` ns; or
* e equals E - 1 modulo 16, and with O and N the word times of the first word of the latest set
  or step on the old and on the new time line, O - X is 0 to ``R_LAT_MAX`` ns and A - N is 0 to
  ``R_LAT_MAX`` ns.

Each difference of two times is (seconds difference) x 10^9 plus the nanoseconds difference, and
a seconds difference outside 0 to 5 makes it out of range. The frame's signature is that of the
lowest-numbered candidate that passes. A good frame with no passing candidate counts in
``R_NO_SIGNATURE`` and goes no further, also when its only failing check is the time.

A good frame with a signature makes a record {stream, sequence number, L, late flag, latency}.
The latency A - X is valid when e equals E. A frame of the previous epoch has no valid latency
and counts in ``R_NO_LATENCY``, and it still counts as a frame and in the sequence figures.

Per-stream figures
~~~~~~~~~~~~~~~~~~

Records of one stream are applied in the order of the words in which their frames ended (the word
that holds the terminate at the receive pins), and records of frames that ended in the same word
on several ports in port order. Each record updates the figures of its stream:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Figure
     - Rule
   * - ``RS_FRAMES``, ``RS_BYTES``
     - Add 1 and L
   * - ``RS_LATE``
     - Add 1 when the late flag is set
   * - ``RS_LAT_MIN``, ``RS_LAT_MAX``, ``RS_LAT_SUM``, ``RS_LAT_COUNT``
     - With a valid latency: minimum and maximum (the first valid latency sets both), add the
       latency, add 1
   * - ``RS_JITTER``
     - With a valid latency that is not the stream's first: J16 = J16 + abs(D) - (J16 >> 4) in
       36 bits, where D is this latency minus the stream's previous valid latency. J16 is
       sixteen times the RFC 3550 interarrival jitter and starts at zero.

The sequence figures use the stream's next expected number n, a window of the 64 numbers
n-1 down to n-64 with a bit set for each number that has arrived, and the count c of window
positions at or after the first number received. The first record of a stream sets n to its
number s plus one, the window to s alone and c to 1, and counts no loss. Each later record takes
d = s - n in 32-bit two's complement arithmetic as a signed number:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Rule
   * - d = 0
     - In order. The window moves on by one and takes s. n = s + 1.
   * - d > 0
     - d numbers are missing. ``RS_LOST`` += d. The window moves on by d + 1 and takes s.
       n = s + 1.
   * - d < 0, s = n-1-i with i < c
     - If s has arrived, ``RS_DUPLICATE`` += 1. Otherwise s is marked, ``RS_REORDERED`` += 1
       and ``RS_LOST`` -= 1.
   * - d < 0 otherwise
     - Older than the window or below the first number received. ``RS_BEYOND`` += 1.

c grows with the window's moves up to 64. A hole inside the window was counted in ``RS_LOST``
when it was passed over, so ``RS_LOST`` never goes below zero. Every figure is 64 bits and wraps
at 2^64, except the minimum and maximum (32 bits) and J16 (36 bits, which it never exceeds).

Snapshot and clear
~~~~~~~~~~~~~~~~~~

A write to ``S_SNAPSHOT`` takes a snapshot of the receive per-stream figures together with the
generator's per-stream counters, and the receive stream statistics window returns the figures at
the latest snapshot. A write to ``R_CLEAR`` sets every per-stream figure and every per-port
receive counter to zero at one instant and acts as a snapshot of zeros, so the window reads zero
for every stream until the next snapshot. A core reset acts as a clear. The stream's next record
after a clear is its first. Per-port receive counters are read live.

Each record, and each frame's count in the per-port counters, is applied wholly before or wholly
after a snapshot or a clear, each on its own side. A frame that ended at the receive pins 64 or more
core cycles before the write reaches the core is before it, and a frame that ended after the write
reached the core is after it.

Time-line epoch
~~~~~~~~~~~~~~~

The time-line epoch is a 4-bit count that is zero after a core reset and advances by one,
wrapping, in the first word of every set and every step. Each word's time belongs to the epoch in
force for that word, and ``P_STATUS`` [7:4] shows it once a set or step has been applied. The
egress writes the epoch of a frame's preamble word into its signature (see `Signature`_), and
the receive side compares it with the epoch of the arrival word.

Capture replay
--------------

Each port can replay a capture from external memory in place of its calendar. A capture is a list
of frames with their send times relative to the start of a loop. The block reads it through one
AXI4 read master and sends every frame in the 2.56 ns word of its scheduled time, exactly as a
time-triggered frame of the calendar, once or in loops. Replay frames take the time-triggered path
of their port, so they are staged, launched, stamped, flagged late and flushed like calendar frames.

AXI4 read master
~~~~~~~~~~~~~~~~

The master runs in the core domain and resets with it. It has the read channels only.

.. list-table:: AXI4 read master (``clk_core``)
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_araddr``
     - out
     - 48
     - Byte address of the burst, a multiple of 64
   * - ``m_axi_arid``
     - out
     - 2
     - Port whose capture is read
   * - ``m_axi_arlen``
     - out
     - 8
     - Beats minus one, 0 to 15
   * - ``m_axi_arsize``
     - out
     - 3
     - Always 6 (64 bytes a beat)
   * - ``m_axi_arburst``
     - out
     - 2
     - Always ``INCR`` (1)
   * - ``m_axi_arcache``, ``m_axi_arprot``, ``m_axi_arqos``
     - out
     - 4, 3, 4
     - From ``RP_AXI_ATTR``
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake. ``m_axi_rready`` is high in every cycle outside reset.
   * - ``m_axi_rdata``
     - in
     - 512
     - Read data, the byte at address a of the beat in bits [8k+7:8k] with k = a mod 64
   * - ``m_axi_rid``
     - in
     - 2
     - Port of the beat
   * - ``m_axi_rresp``
     - in
     - 2
     - ``OKAY`` (0), ``EXOKAY`` (1) taken as ``OKAY``, ``SLVERR`` (2) or ``DECERR`` (3)
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a burst. Not read: the master counts the beats of each burst.

A burst has 1 to 16 beats and never crosses a 1 KB boundary. At most one burst is requested a
cycle, and the ports that have bytes left to read and free buffer space take turns. The master
requests a burst only when the port's buffer has room for all its beats, so it takes every beat in
the cycle it is offered. Beats of different IDs may interleave and bursts of different IDs may
complete in any order. Beats of one ID must arrive in the order of their bursts, as AXI4 requires.
``m_axi_araddr``, ``m_axi_arid`` and the other request fields are stable while ``m_axi_arvalid``
is high and ``m_axi_arready`` is low.

The memory side of the port must be reset together with the core domain. A beat of a burst
requested before a core reset cannot be told from a new one, so the master gives no defined result
when such a beat arrives after the reset. ``m_axi_arvalid`` is low and ``m_axi_rready`` is low
while the core domain is in reset.

Capture format
~~~~~~~~~~~~~~

A capture occupies the bytes [base, base + size) of memory. The base is a multiple of 64 and the
size a multiple of 16. The capture is a sequence of records in the order they are sent. A record is
a 16-byte header followed by the bytes of the frame from the destination address up to, but not
including, the FCS, padded with any bytes to a multiple of 16. The block appends the FCS. Header
fields are little-endian.

.. list-table:: Record header
   :header-rows: 1
   :widths: 10 10 80

   * - Bytes
     - Field
     - Meaning
   * - 0 to 3
     - sec
     - Seconds of the send time relative to the start of the loop
   * - 4 to 7
     - ns
     - Nanoseconds of the relative send time, below 10^9
   * - 8 to 9
     - len
     - Frame length in bytes including the FCS, 60 to 9,600
   * - 10
     - flags
     - Bit 0 sends the frame with an inverted FCS. Bit 1 pushes a timestamp FIFO entry at the
       launch. Bit 2 stamps the signature at the signature offset. Other bits are ignored.
   * - 11
     - sig_off
     - Byte offset of the signature in the frame. Bit 0 is ignored, so the offset is even.
   * - 12 to 15
     - tag
     - Reported in the timestamp FIFO in place of the sequence number

A record with len bytes therefore takes 16 + 16 x ceil((len - 4) / 16) bytes. A stamped frame must
carry the signature placeholder that the generator builds (flags word with the magic value and
epoch 0, any stream and sequence number, zero launch time and zero compensation word) with a UDP
checksum computed over it. The block writes the launch time, the late flag, the time-line epoch and
the compensation word at the launch as for a generated frame (see `Signature`_), so the UDP checksum
stays valid. The block checks neither the placeholder nor the checksum. A signature that does not
end before the FCS is stamped only in the bytes sent, as for a generator frame.

Replay registers
~~~~~~~~~~~~~~~~

The registers of port p are at 0x00_8000 + 0x100 x p. Time fields follow the layout of the
calendar registers.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 8 8 44

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x00
     - ``RP_BASE_LO``
     - [31:6]
     - RW
     - 0
     - Base address bits [31:6], bits [5:0] read 0
   * - 0x04
     - ``RP_BASE_HI``
     - [15:0]
     - RW
     - 0
     - Base address bits [47:32]
   * - 0x08
     - ``RP_SIZE``
     - [31:4]
     - RW
     - 0
     - Capture size in bytes, bits [3:0] read 0
   * - 0x0C to 0x14
     - ``RP_START_SEC_HI``, ``RP_START_SEC_LO``, ``RP_START_NS``
     - time
     - RW
     - 0
     - Start time S of the first loop, ns in [29:0]
   * - 0x18
     - ``RP_LOOPS``
     - [31:0]
     - RW
     - 0
     - Loops to send, 0 sends until stopped
   * - 0x1C
     - ``RP_PERIOD_SEC``
     - [31:0]
     - RW
     - 0
     - Seconds of the loop period P
   * - 0x20
     - ``RP_PERIOD_NS``
     - [29:0]
     - RW
     - 0
     - Nanoseconds of P
   * - 0x24
     - ``RP_CTRL``
     - [1:0]
     - CMD
     - 0
     - Writing bit 0 arms the replay, bit 1 stops it. Bit 0 is taken first when both are set,
       so a stop in the write of an accepted arm ends that replay before it emits a record.
   * - 0x28
     - ``RP_STATE``
     - [2:0]
     - RO
     - 0
     - State, see the table below
   * - 0x2C
     - ``RP_REFUSAL``
     - [2:0]
     - RO
     - 0
     - Reason of the latest refused arm: 1 time, 2 calendar, 3 busy, 4 parameter
   * - 0x30
     - ``RP_ERR_ADDR_LO``
     - [31:0]
     - RO
     - 0
     - Address of the error, bits [31:0]
   * - 0x34
     - ``RP_ERR_ADDR_HI``
     - [15:0]
     - RO
     - 0
     - Address of the error, bits [47:32]
   * - 0x38
     - ``RP_LOOPS_DONE``
     - [31:0]
     - RO
     - 0
     - Loops of which every record was emitted since the latest arm, wrapping

The register ``RP_AXI_ATTR`` at 0x00_8800 holds ``m_axi_arcache`` in [3:0], ``m_axi_arprot`` in
[6:4] and ``m_axi_arqos`` in [11:8], RW, reset 0x002 (normal non-cacheable, unprivileged, secure,
QoS 0). A write to the base, size, start, loop or period registers of a port whose replay is armed,
running or draining answers ``SLVERR`` and changes nothing.

.. list-table:: Replay states
   :header-rows: 1
   :widths: 10 16 74

   * - Value
     - State
     - Meaning
   * - 0
     - idle
     - Never armed since the core reset
   * - 1
     - armed
     - Armed, no record emitted yet
   * - 2
     - running
     - Records are being emitted
   * - 3
     - draining
     - Emission has ended, and frames or reads of the replay are still in the block
   * - 4
     - done
     - Every loop was sent and nothing of the replay is left in the block
   * - 5
     - stopped
     - Ended by a stop, and nothing of the replay is left in the block
   * - 6
     - format error
     - Ended by a format error, and nothing of the replay is left in the block
   * - 7
     - bus error
     - Ended by a bus error, and nothing of the replay is left in the block

The ports' statistics windows hold the replay counters ``S_RP_FRAMES``, ``S_RP_BYTES``,
``S_RP_LATE`` and ``S_RP_FLUSHED`` (see `Port statistics`_).

Arming
~~~~~~

An arm is refused, answers ``SLVERR`` and changes nothing but ``RP_REFUSAL`` when any of these
holds at the cycle in which the write reaches the core, checked in this order:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Reason
     - Condition
   * - busy (3)
     - The replay is armed, running or draining
   * - parameter (4)
     - The size is 0, base + size is above 2^48, ``RP_START_NS`` or ``RP_PERIOD_NS`` is 10^9 or
       more, or the loop count is not 1 and the period is 0
   * - calendar (2)
     - ``C_OPER_COUNT`` of the port is not 0, or a calendar commit of the port is pending
   * - time (1)
     - S is below TL + 4,000 ns, where TL is the time of the current core word

A calendar commit of a port is refused with reason 4 (replay) while the port's replay is armed,
running or draining and ``C_ADMIN_COUNT`` of the port is not 0. A commit with a count of 0 is
accepted. Calendar and replay therefore never feed one port at once, and every calendar frame of
the port is scheduled before every replay frame.

An accepted arm sets ``RP_STATE`` to armed, clears ``RP_LOOPS_DONE``, ``RP_ERR_ADDR_LO`` and
``RP_ERR_ADDR_HI``, and starts reading the capture at once. ``RP_REFUSAL`` keeps its value. When a
write sets both bits and the arm is refused, the stop still acts on the replay as it stands and
the write answers ``SLVERR``.

Scheduled time and emission
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Loop k, counted from 0, starts at L_k = S + k x P. The record with relative time r in loop k is
scheduled at L_k + r, in normalized seconds and nanoseconds. A record is emitted into the port's
time-triggered path when the whole record is in the prefetch buffer and its scheduled time is below
TL + 4,000 ns, at most one record a cycle. The replay state turns from armed to running with the
first record emitted.

A replay frame starts in the word that contains its scheduled time when the wire is free and it
was staged in time, as for a calendar frame. Otherwise it leaves as soon as the wire and its bytes
allow, in record order, flagged late and counted in ``S_LATE`` and ``S_RP_LATE``. A record that
arrives from memory too late to be emitted a lookahead ahead is emitted at once and leaves late. A
record whose time is below that of the record before it is sent right after its predecessor and is
late if it leaves after its word. No replay frame is dropped.

The last record of the capture is the record that ends at base + size. When a loop's last record is
emitted the loop counts in ``RP_LOOPS_DONE``, and the next loop starts from the base. The capture
is read again from the base for the next loop without a pause. With a loop count of n, emission
ends after the last record of loop n - 1. With a count of 0 it ends only at a stop or an error.

When emission has ended, the state turns to draining. Frames already emitted still leave, and
reads still in flight complete and their data is discarded. The state turns to done, stopped or
an error, and the interrupt bit of that outcome is set, when every frame of the replay has left or
been flushed and no read is outstanding.

Stop
~~~~

A write of bit 1 of ``RP_CTRL`` ends emission of an armed or running replay in the cycle in which
it reaches the core. Records emitted before it still leave. The replay then drains and ends in the
stopped state. A stop of an armed replay sends nothing. A stop in any other state does nothing and
answers ``OKAY``.

Errors
~~~~~~

An error ends emission like a stop, and the replay drains and ends in the error state, with the
address of the error in ``RP_ERR_ADDR_LO`` and ``RP_ERR_ADDR_HI``. Only the first error of a
replay is kept.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Error
     - Cause and latched address
     - Records sent
   * - format
     - A header with len outside 60 to 9,600 or ns of 10^9 or more, or a record that runs past
       base + size. The address is that of the header.
     - Every record before the bad one
   * - bus
     - A beat with ``SLVERR`` or ``DECERR``. The address is that of the beat, a multiple of 64.
     - Every record before the first one that holds a byte of that beat

A record is checked when the parser reaches its header, and the bus error of a beat is taken when
the parser reaches the first record that holds a byte of it. The data of a failed beat is never
used. An error in a loop after the first is found in that loop, so the loops before it are sent
whole. The parser does not run during a step sequence, so an error is never taken there. A beat
that fails during the sequence is taken after the restart, when the parser reaches it.

Guard band
~~~~~~~~~~

While a port's replay is armed or running, the guard band of the port takes as the next
time-triggered launch the scheduled time of the next record that is not yet emitted. While its
header is not yet in the buffer or its time is being formed, and during the port's step sequence,
that time is unknown and no background frame starts on the port.
A slow memory can therefore hold background traffic back but never delays a replay frame. In the
draining state the guard band sees only the frames already emitted.

Replay across a time step
~~~~~~~~~~~~~~~~~~~~~~~~~

A set or step runs the port's step sequence as for a calendar (see `Time step`_). A replay frame
that has been built or is being built is flushed and counts once in ``S_FLUSHED`` and
``S_RP_FLUSHED``, and in no stream counter. A record that was emitted but whose copy into the
staging buffer had not started is discarded without a count. When the port's rewind ends, at word
time W_r, emission restarts at the oldest record not copied, with R = W_r + 4,000 ns. If that
record's scheduled time L + r is below R, the start of its loop and of every later loop moves
forward by R - (L + r), so the record is scheduled at R and the rest of the capture keeps its
spacing. Otherwise every time stays as it was, in the new time line. The same holds for an armed
replay that has emitted nothing, which therefore keeps S unless its first record would be
scheduled below R. ``RP_LOOPS_DONE`` then counts the loops that end before the restarted record.

When emission ended by a stop, an error or the end of the last loop before the step's event word,
the restart emits records only up to the last one emitted before, and the replay then drains as
before. A stop during the step sequence takes effect at once, and the records discarded by the
step are not emitted again. Replay frames carry no stream state, so the rewind writes nothing for
them.

Statistics and timestamps
~~~~~~~~~~~~~~~~~~~~~~~~~

Replay frames count in the port counters ``S_FRAMES``, ``S_BYTES``, ``S_LATE`` and ``S_FLUSHED``
like calendar frames, and also in ``S_RP_FRAMES``, ``S_RP_BYTES``, ``S_RP_LATE`` and
``S_RP_FLUSHED``. They count in no per-stream counter and never touch a stream's launch mark. A
launched replay frame with the timestamp flag pushes one timestamp FIFO entry with ``T_ID`` bit 30
set, the stream field 0, the tag in ``T_SEQ``, and its launch time and late flag.

Resets
~~~~~~

A core reset ends every replay, clears the replay registers and the replay counters, and returns
every port to idle. A host reset alone leaves replays running, as it does for the generator.

Interrupt
---------

``irq`` is high while any bit of ``G_IRQ_STATUS`` and ``G_IRQ_ENABLE`` are both set. It reaches the
host domain through a synchronizer, and follows a change of the status bits within one core
cycle and three host cycles.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bit
     - Name
     - Set when
   * - [3:0]
     - ``IRQ_CAL_DONE``
     - The calendar commit of port p (bit p) is done
   * - [7:4]
     - ``IRQ_CAL_REFUSED``
     - A calendar commit of port p (bit 4 + p) is refused
   * - 8
     - ``IRQ_STRM_DONE``
     - The stream commit is done
   * - 9
     - ``IRQ_STRM_REFUSED``
     - A stream commit is refused
   * - 10
     - ``IRQ_TS``
     - The timestamp FIFO is not empty, a level that a write cannot clear
   * - 11
     - ``IRQ_STEP_DONE``
     - The step sequences of all ports have ended
   * - [15:12]
     - ``IRQ_RP_DONE``
     - The replay of port p (bit 12 + p) has ended in the done state
   * - [19:16]
     - ``IRQ_RP_STOPPED``
     - The replay of port p (bit 16 + p) has ended in the stopped state
   * - [23:20]
     - ``IRQ_RP_ERROR``
     - The replay of port p (bit 20 + p) has ended in an error state

Bits other than ``IRQ_TS`` stay set until written with 1. When an event and a clear meet in one
cycle the bit stays set.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Host write to a calendar bank or ``C_ADMIN_*`` of a port whose commit is pending, including
       the cycles of the swap
     - ``SLVERR``, no change
   * - Host write to the descriptor of a marked stream, to a layout, modifier definition,
       template byte or list register of a marked template, or to a mark command register while
       a stream commit is pending
     - ``SLVERR``, no change
   * - Host write to the descriptor of a stream or to a template that is not marked while a
       stream commit is pending
     - Accepted. Only the administrative copy changes, the pending commit continues unchanged,
       and the first later commit that marks the stream or template puts the contents in force.
   * - Host write to a template's layout, modifier definition, template byte or list register
       while a frame job made from its retired copy has not been read by its lane
     - ``SLVERR``, no change, also after the commit is done. The template's ``M_TMPL_BUSY`` bit
       is set for exactly as long.
   * - Host read of ``M_TMPL_BUSY`` and a lane reading the last job of a retired copy
     - The bit reads set or clear, and a write to the template that reaches the core after a read
       of clear is accepted
   * - Commit requested while one of the same kind is pending
     - Refused as busy, the pending commit continues unchanged
   * - Calendar or stream commit request that reaches the core in the cycle in which the pending
       commit of the same kind completes
     - The pending commit completes and the request is refused as busy. Both interrupt bits of
       the kind are set (``IRQ_CAL_DONE`` and ``IRQ_CAL_REFUSED`` of the port, or
       ``IRQ_STRM_DONE`` and ``IRQ_STRM_REFUSED``). The status reads refused with reason busy and
       the pending bit clear, which no other order of events leaves.
   * - Change-time register written while a commit is pending
     - Accepted, and used only by the next commit request
   * - Calendar commit requested while the port's step sequence runs
     - Accepted or refused by the usual rules, and the swap is applied when emission restarts
   * - Clock write while a set, step or increment change is being applied
     - ``SLVERR``, no change
   * - Calendar commit and stream commit with the same change time
     - Independent. Frames of the new calendar choose copies by their scheduled time against T
       like any other frame.
   * - Host access and datapath on one memory (calendar bank, descriptors, templates, layouts,
       modifier definitions, lists, counters)
     - The datapath goes first, and the access completes within the response time. Host writes
       reach only administrative copies that no frame uses, so the order is not observable.
   * - Host write to the copy in use
     - Cannot happen. The operational copy has no address. The administrative copy is in use
       only for a marked stream or template while its commit is pending, or for a template while
       a frame job made from it has not been read by its lane, and writes are refused in both
       cases.
   * - Counter read while the counter is being updated
     - A per-stream counter returns its snapshot value, unaffected by the update. A per-port
       counter returns the value before or after the update, and the held high word keeps the
       pair consistent.
   * - Snapshot and a counter update in the same cycle
     - The order is free, and the event is wholly in or wholly out of the snapshot
   * - Timestamp pop and push in the same cycle
     - Both happen. A pop of an empty FIFO answers ``SLVERR``.
   * - Interrupt event and clearing write to its bit
     - The bit stays set
   * - Snapshot or ``R_CLEAR`` and a receive record of the same stream
     - The record is wholly before or wholly after, under the rule of `Snapshot and clear`_
   * - Receive per-stream read while the stream's record is applied
     - The read returns the snapshot value, unaffected by the record
   * - Receive per-port counter read while a frame is counted
     - The value before or after the count, and the held high word keeps the pair consistent
   * - Write to ``R_CTRL``, ``R_SIG_OFFk``, ``R_MAX_LEN`` or ``R_LAT_MAX`` while a frame arrives
     - The frame uses the old values or the new, which is free
   * - Records of four ports for one stream ending in one word
     - Applied in port order, each exactly as if applied alone
   * - Receive frame arriving while the clock is set or stepped
     - Its arrival time and epoch are those of its start word, as the time line gives them
   * - Background slot write while the slot has a request outstanding
     - The request keeps the stream and pacing mode it was made with. Its job is admitted, and its
       frame starts, under the settings in force when each is checked.
   * - Time step while a step sequence runs
     - The sequences restart, and each frame is flushed and counted once
   * - Time step while a calendar commit is pending
     - The commit stays pending, the old calendar runs until S in the new time line, and S does
       not change
   * - Time step that moves the time past S of a pending calendar commit
     - The new calendar is in force when emission restarts, and the commit is done in that word
   * - Time step while a stream commit is pending
     - The commit stays pending, T does not change, and copies are chosen against T in the new
       time line
   * - Time step in the two words before the word in which a stream commit completes
     - The commit completes, because its conditions are checked two words behind, and frames use
       the new copies from then on
   * - Frequency adjustment during a background frame
     - The guard band bound still holds, no time-triggered frame is delayed
   * - Stream commit that disables a stream with frames staged
     - Frames scheduled below T leave, later requests are dropped
   * - Replay arm and calendar commit of the same port
     - The one that reaches the core first is taken by the rules above, so the later one is refused
       when the calendar has entries. Their order is that of the host writes.
   * - Write to a replay's base, size, start, loop or period register while it is armed, running
       or draining
     - ``SLVERR``, no change
   * - Replay stop and a time step
     - The stop takes effect in the cycle it reaches the core. A stop before the step's event
       word lets the restart send again the records that the step discarded, up to the last one
       emitted before the stop. A stop in the event word or later sends none of them. The replay
       ends stopped after the port's rewind.
   * - Replay error and a stop, or an error after emission has ended
     - The first to reach its cycle ends emission and sets the final state. No error is taken
       after a stop or after the last loop, and beats read after it are discarded.
   * - Replay bus error during a step sequence
     - The error is taken after the restart, when the parser reaches the first record that holds
       a byte of the failed beat, as in any other cycle.
   * - Replay arm accepted in the event word of a step, or during the port's step sequence
     - The arm starts the replay afresh, and the step sequence does not move its times
   * - Write to ``RP_AXI_ATTR`` while reads are outstanding
     - A request already offered on ``m_axi_arvalid`` keeps its attributes, and every later
       request carries the new ones
   * - Host reset with a write outstanding
     - The write may or may not take effect, and its response is lost
   * - Core reset with accesses outstanding
     - Each completes with ``SLVERR``, or with its answer if the core answered it before the reset
