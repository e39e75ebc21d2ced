Reedling-LBIST interface specification
======================================

Reedling-LBIST tests a logic core through its scan chains. On the tester, a scan-compression
codec expands a few scan-in channels onto many internal chains and folds the chains back onto
a few scan-out channels, with X masking. In system, at power-on or on a software command, a
logic BIST run loads the same chains from a pseudo-random pattern generator (PRPG), compacts
their responses into a multiple-input signature register (MISR) and compares the signature
with an expected one. In both, capture is at speed: an on-chip clock controller (OCC) per core
clock domain gives that domain exactly one or two pulses of its own functional clock between
shifts. A bypass mode concatenates the chains for uncompressed debug, and in functional mode
the block passes the core clocks through.

The block is separate from the memory BIST. Its top is ``rl_lbist_top``, and it builds and
tests without any memory BIST file.

.. code-block:: text

    APB4 ────┐
    1687 TDR ┤ rl_lbist_access ── config, commands ── rl_lbist_ctrl ── scan enable, requests ─┐
             │  registers, TDR + handshake,  status    (sequence, capture,                     │
             │  power-on program                        time-outs, compare)                    │
             │                                             │ seed, shift strobe, permit        │
    scan_in ─┼──────────▶ rl_lbist_prpg (PRPG, decompressor, phase shifter) ──▶ chain_si       │
    scan_clk ┤ codec clk  rl_lbist_compact (masks, compactor, MISR) ◀────────── chain_so       │
    scan_out ◀┘           (bypass paths in both)                                               │
    dom_clk[d] ─────────▶ rl_lbist_occ x NUM_DOMAIN ──▶ cut_clk[d] ◀──────────────────────────┘

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Sets
   * - ``NUM_CHAIN``
     - 64
     - 8 to 256
     - internal scan chains
   * - ``NUM_SCAN_IN``
     - 4
     - 1 to 16
     - tester scan-in channels
   * - ``NUM_SCAN_OUT``
     - 4
     - 1 to 16
     - tester scan-out channels
   * - ``NUM_DOMAIN``
     - 4
     - 1 to 8
     - core clock domains, one OCC each
   * - ``MAX_SHIFT``
     - 4,096
     - 2 to 65,535
     - longest shift length that a command accepts
   * - ``HAS_TDR``
     - 1
     - 0 or 1
     - whether the IEEE 1687 TDR client is built

Two builds are shipped: the default build (file list ``rtl/rl_lbist_default.f``) and one
without the TDR (``rtl/rl_lbist_no_tdr.f``, define ``RL_LBIST_NO_TDR``). Without the TDR the
TDR ports stay on the top, ``tdr_tdo`` is driven low and the other TDR inputs are ignored.

Two derived constants are used below. The initialization length is
``INIT_LEN = ceil(64 / NUM_SCAN_IN)`` and the mask preamble length is
``PREAMBLE_LEN = ceil(NUM_CHAIN / NUM_SCAN_IN)``. The number of bypass paths is
``NUM_PATH = min(NUM_SCAN_IN, NUM_SCAN_OUT, NUM_CHAIN)``. The clock-switch bound is
``SWITCH_TIMEOUT = 1,024`` ``clk`` cycles.

Ports
-----

Every port of ``rl_lbist_top`` is listed below. Widths use the build parameters.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk``
     - in
     - 1
     -
     - BIST clock, 425 MHz. Runs the access, the controller and, outside the tester modes,
       the codec
   * - ``rst_n``
     - in
     - 1
     - ``clk``
     - core reset, active low, synchronous to ``clk``
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - ``clk``
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - ``clk``
     - APB4 byte address. Bits 1:0 are ignored
   * - ``pwdata``
     - in
     - 32
     - ``clk``
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - ``clk``
     - APB4 write strobes. A write must have all four set
   * - ``pprot``
     - in
     - 3
     - ``clk``
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - ``clk``
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - ``clk``
     - APB4 ready. Low while the core reset is asserted, high otherwise (no wait states)
   * - ``pslverr``
     - out
     - 1
     - ``clk``
     - APB4 error, with ``pready`` in the access phase of a rejected transfer
   * - ``irq``
     - out
     - 1
     - ``clk``
     - completion interrupt, level, ``IRQ.DONE`` and ``IRQ_ENABLE.EN``
   * - ``tck``
     - in
     - 1
     -
     - TDR clock, up to 100 MHz
   * - ``tdr_rst_n``
     - in
     - 1
     - ``tck``
     - TDR reset, active low, synchronous to ``tck``
   * - ``tdr_select``
     - in
     - 1
     - ``tck``
     - the TDR is selected in the scan path
   * - ``tdr_capture``, ``tdr_shift``, ``tdr_update``
     - in
     - 1 each
     - ``tck``
     - Capture-DR, Shift-DR and Update-DR states of the TAP, qualified by ``tdr_select``
   * - ``tdr_tdi``
     - in
     - 1
     - ``tck``
     - serial data in
   * - ``tdr_tdo``
     - out
     - 1
     - ``tck``
     - serial data out, bit 0 of the TDR; the TAP retimes it on the falling edge of ``tck``
   * - ``autostart``
     - in
     - 1
     - tie
     - run the power-on program after each core reset
   * - ``por_shift_len``, ``por_pattern_count``, ``por_capture_timeout``
     - in
     - 16 each
     - tie
     - power-on ``SHIFT_LEN``, ``PATTERN_COUNT`` and ``CAPTURE_TIMEOUT``
   * - ``por_seed``, ``por_signature``
     - in
     - 64 each
     - tie
     - power-on PRPG seed and expected signature
   * - ``por_chain_mask``
     - in
     - ``NUM_CHAIN``
     - tie
     - power-on static chain mask
   * - ``por_domain_mask``
     - in
     - ``NUM_DOMAIN``
     - tie
     - power-on capture domains
   * - ``por_divider``
     - in
     - 4
     - tie
     - power-on shift divider (1, 2, 4 or 8)
   * - ``por_settle``
     - in
     - 8
     - tie
     - power-on settle cycles
   * - ``lbist_done``
     - out
     - 1
     - ``clk``
     - the power-on run has ended (any status); low until then and after every core reset
   * - ``lbist_pass``
     - out
     - 1
     - ``clk``
     - the power-on run ended with PASS; valid when ``lbist_done`` is high
   * - ``scan_clk``
     - in
     - 1
     -
     - tester shift clock, up to 100 MHz, may be stopped
   * - ``scan_en``
     - in
     - 1
     - ``scan_clk``
     - tester scan enable
   * - ``scan_in``
     - in
     - ``NUM_SCAN_IN``
     - ``scan_clk``
     - tester scan-in channels
   * - ``scan_out``
     - out
     - ``NUM_SCAN_OUT``
     - ``scan_clk``
     - tester scan-out channels, each from a flop of the codec
   * - ``test_mode``
     - out
     - 1
     - ``clk``
     - high while ``STATUS.MODE`` is COMPRESSION or BYPASS
   * - ``chain_si``
     - out
     - ``NUM_CHAIN``
     - codec
     - scan input of each core chain
   * - ``chain_so``
     - in
     - ``NUM_CHAIN``
     - ``cut_clk``
     - scan output of each core chain (its last flop)
   * - ``dom_clk``
     - in
     - ``NUM_DOMAIN``
     -
     - functional clock of each core domain, up to 425 MHz, asynchronous to every other clock,
       may stop and restart
   * - ``cut_clk``
     - out
     - ``NUM_DOMAIN``
     -
     - clock of each core domain as seen by its flops
   * - ``cut_scan_enable``
     - out
     - 1
     -
     - scan enable of every core scan flop

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Runs
   * - ``clk``
     - access, controller, OCC request and report synchronizers, codec in idle and LBIST
   * - ``tck``
     - TDR shift register and its half of the handshake
   * - ``scan_clk``
     - codec in the tester modes
   * - ``dom_clk[d]``
     - OCC d

The codec (PRPG, decompressor, masks, compactor and MISR) runs on the codec clock. A
glitch-free clock mux takes it from ``clk`` in idle and LBIST and from ``scan_clk`` in the
tester modes. The mux switches only on a command, while no run is in progress, and reports the
clock it has selected as a level synchronized into ``clk`` (``STATUS.CODEC_SCAN``).

Every flop resets synchronously, with these exceptions, which assert their reset at once and
release it on their own clock: the ``scan_clk``-side select flops of the codec clock mux,
the codec reset synchronizer and the OCC control flops in each ``dom_clk`` domain. The
``scan_clk``-side select flops reset with ``rst_n`` itself, which releases while their input is
low, because the select stays on ``clk`` through and after a reset. The ``clk``-side select
flops of the mux reset synchronously on the falling edge of ``clk``, which runs through every
core reset.
They are the exceptions because their clock may be stopped during a reset. A core reset
(``rst_n`` low) clears the ``scan_clk``-side select flops of the codec clock mux at once,
because ``scan_clk`` may be stopped high, and the ``clk``-side select flops at the next falling
edge of ``clk``, so a ``clk`` pulse in progress completes. The codec clock then stays low for
the rest of the reset, and after the reset the ``clk`` select rises on ``clk``, giving only
full pulses. A ``scan_clk`` pulse in progress when a core reset asserts may be cut short; that
and the switch time-out of Tester modes are the only exceptions to the pulse-width rule, and
the tester does not assert a core reset
while it shifts. The codec therefore runs on ``clk`` after a reset even when ``scan_clk`` is
stopped, and every OCC returns to functional pass-through even when its domain clock is
stopped.

.. list-table:: What each reset does alone
   :header-rows: 1

   * - Reset
     - Effect
   * - core reset (``rst_n``)
     - Ends any run or tester session without a completion status. Registers return to their
       reset values, the ERROR register included. The codec clock returns to ``clk``. Each
       OCC closes its shift gate and opens its functional gate at the next low phase of the
       clock concerned, and a stopped domain stays in reset until its clock runs again.
       ``pready`` is low while ``rst_n`` is low. The TDR half sees the core reset through a
       reset synchronizer in ``tck``: while it lasts, ``READY`` captures as 0, an update is
       dropped, and a request in flight is withdrawn. ``lbist_done`` and ``lbist_pass`` fall
   * - TDR reset (``tdr_rst_n``)
     - Clears the TDR shift register and its half of the handshake. A request in flight is
       withdrawn: the access it carried is done exactly once or not at all, and its result is
       lost. Nothing that APB started is affected, and no command is aborted
   * - reset of a domain clock alone
     - There is none. A stopped ``dom_clk`` holds its OCC where it is (see Capture)

After a reset ends, the first ``clk`` cycle can carry an APB access phase, and it is served.
A read in that cycle returns the reset values, because its setup phase ended at a reset edge,
except that STATUS.BUSY reads 1 when ``autostart`` is high (see Power-on program).
After a TDR reset, the first Capture-DR captures ``READY`` as 1 only once the core half has
dropped its acknowledge of any earlier request.

Register map
------------

Registers are 32 bits. Reserved bits read as zero and writes to them are ignored, except in
``CMD``, where a set reserved bit rejects the command. Configuration registers (offsets
``0x040`` to ``0x09C``) are locked from the acceptance of a command until the block is idle
again, and for the whole of a tester session: a write to one of them while locked is rejected
with code LOCKED and changes nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x4C42_0100``
     - block identifier
   * - ``0x004``
     - ``BUILD``
     - RO
     - build
     - ``[8:0]`` NUM_CHAIN, ``[13:9]`` NUM_SCAN_IN, ``[18:14]`` NUM_SCAN_OUT,
       ``[22:19]`` NUM_DOMAIN, ``[23]`` HAS_TDR
   * - ``0x008``
     - ``MAX_SHIFT``
     - RO
     - build
     - ``[15:0]`` MAX_SHIFT
   * - ``0x010``
     - ``CMD``
     - WO
     - 0
     - ``[3:0]`` OPCODE; ``[31:4]`` reserved, must be zero. Reads return 0
   * - ``0x014``
     - ``STATUS``
     - RO
     - 0 (see Power-on program)
     - ``[0]`` BUSY, ``[2:1]`` MODE, ``[3]`` CODEC_SCAN, ``[6:4]`` RESULT,
       ``[11:8]`` TIMEOUT_SOURCE, ``[12]`` TESTER_PROTOCOL, ``[13]`` TESTER_TIMEOUT,
       ``[14]`` OCC_READY, ``[15]`` OCC_TEST, ``[31:16]`` CAPTURES
   * - ``0x018``
     - ``IRQ``
     - W1C
     - 0
     - ``[0]`` DONE, set by every completion status
   * - ``0x01C``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - ``[0]`` EN. Not locked
   * - ``0x020``
     - ``ERROR``
     - RO, any write clears
     - 0
     - ``[4:0]`` CODE of the last rejection, ``[6:5]`` SOURCE (0 APB, 1 TDR, 2 power-on),
       ``[15:8]`` COUNT of rejections, saturating at 255
   * - ``0x024``
     - ``MISR_LO``
     - RO
     - 0
     - MISR bits 31:0
   * - ``0x028``
     - ``MISR_HI``
     - RO
     - 0
     - MISR bits 63:32
   * - ``0x030``
     - ``POWERON``
     - RO
     - 0
     - ``[0]`` AUTOSTART as sampled, ``[1]`` LBIST_DONE, ``[2]`` LBIST_PASS
   * - ``0x040``
     - ``SHIFT_LEN``
     - RW, locked
     - 0
     - ``[15:0]`` L, the shift length (the longest chain)
   * - ``0x044``
     - ``PATTERN_COUNT``
     - RW, locked
     - 0
     - ``[15:0]`` P, the number of patterns of a run
   * - ``0x048``
     - ``STOP``
     - RW, locked
     - 0
     - ``[15:0]`` PATTERN K, ``[16]`` EN
   * - ``0x04C``
     - ``CAPTURE``
     - RW, locked
     - ``0x0000_0412``
     - ``[1:0]`` PULSES (1 or 2), ``[7:4]`` DIVIDER D (1, 2, 4 or 8), ``[15:8]`` SETTLE S
   * - ``0x050``
     - ``DOMAIN_MASK``
     - RW, locked
     - all domains
     - ``[7:0]`` one bit per domain that captures. All eight bits are stored and read back
   * - ``0x054``
     - ``CAPTURE_TIMEOUT``
     - RW, locked
     - ``0x0000_0100``
     - ``[15:0]`` CT in ``clk`` cycles
   * - ``0x058``
     - ``SEED_LO``
     - RW, locked
     - 0
     - PRPG seed bits 31:0
   * - ``0x05C``
     - ``SEED_HI``
     - RW, locked
     - 0
     - PRPG seed bits 63:32
   * - ``0x060``
     - ``SIGNATURE_LO``
     - RW, locked
     - 0
     - expected signature bits 31:0
   * - ``0x064``
     - ``SIGNATURE_HI``
     - RW, locked
     - 0
     - expected signature bits 63:32
   * - ``0x068``
     - ``TESTER_CFG``
     - RW, locked
     - 0
     - ``[0]`` PATTERN_MASK_EN, per-pattern masking in compression mode
   * - ``0x080`` + 4n
     - ``CHAIN_MASK``\ n, n = 0 to 7
     - RW, locked
     - 0
     - static mask, bit j masks chain 32n + j. Bits of chains at or above NUM_CHAIN read 0

Any other offset is unmapped: a read returns 0 and the transfer is rejected with code
BAD_ACCESS, and so is a write to a read-only register or a write whose ``pstrb`` is not
``4'b1111``.

.. list-table:: STATUS fields
   :header-rows: 1

   * - Field
     - Meaning
   * - BUSY
     - a command is in progress, from its acceptance to its completion status
   * - MODE
     - 0 IDLE, 1 LBIST (while a run is in progress), 2 COMPRESSION, 3 BYPASS
   * - CODEC_SCAN
     - the codec clock mux reports ``scan_clk`` selected
   * - RESULT
     - completion status of the last command: 0 NONE, 1 PASS, 2 FAIL, 3 ABORTED, 4 TIMEOUT,
       5 ERROR
   * - TIMEOUT_SOURCE
     - source of the last time-out: 0 to 7 the domain, 8 the clock switch, 9 the run watchdog
   * - TESTER_PROTOCOL
     - sticky: in this tester session ``scan_en`` rose before a capture had ended
   * - TESTER_TIMEOUT
     - sticky: in this tester session a capture handshake timed out
   * - OCC_READY
     - every OCC reports functional mode and idle. A live level, so it reads 1 in the first
       cycle after a reset. After a TIMEOUT, and after an ABORT in the Test mode step of a
       run, it can read 1 and then fall for a while, when a slow OCC takes a test-mode level
       that was raised only briefly. A START_LBIST written at once can then be rejected with
       OCC_NOT_READY, and software waits for OCC_READY to rise again and repeats the command
   * - OCC_TEST
     - every OCC reports test mode with its functional gate closed
   * - CAPTURES
     - captures completed in the current or last run (one per pattern)

The two sticky tester bits are cleared when a tester session is entered and by CLEAR_STATUS.

APB and TDR access
------------------

APB4 transfers take no wait states. A read returns the register as it stands at the rising
edge that ends the setup phase, and a write takes effect at the rising edge that ends the
access phase. ``pslverr`` is set in the access phase of a rejected transfer, and the
ERROR register shows the rejection from the next cycle.

The TDR is 43 bits long. Bit 0 is shifted out first on ``tdr_tdo`` and ``tdr_tdi`` enters bit
42.

.. list-table:: TDR fields
   :header-rows: 1

   * - Bits
     - Update-DR (access)
     - Capture-DR
   * - ``[31:0]``
     - write data
     - read data of the last completed read
   * - ``[41:32]``
     - word address (byte offset / 4)
     - ``[32]`` ERROR, ``[33]`` READY, others 0
   * - ``[42]``
     - 1 write, 0 read
     - 0

An Update-DR sends an access only when ``READY`` was set at the last Capture-DR and still is,
and exactly 43 Shift-DR cycles came after that Capture-DR; any other update is dropped. The
captured ERROR bit shows the outcome of the last update: 1 if it was dropped or its access was
rejected, 0 if its access was served. A dropped update does not change the ERROR register. A
request that a TDR reset withdraws before the core half has served it is not served. A sent
access crosses to ``clk`` by a four-phase level handshake (request, acknowledge, request low,
acknowledge low) through two-flop synchronizers in both directions, so a reset on either side
can neither fake nor repeat a transfer. ``READY`` falls when an access is sent and rises when
the acknowledge has fallen again, within 8 ``tck`` cycles and 10 ``clk`` cycles of the
Update-DR that sent it, and within the same time after a TDR reset or a core reset has ended. A
tester waits that long (in Run-Test/Idle) before it captures the result. ERROR then tells
whether the access was rejected, and the read data of a read is captured at the next
Capture-DR.

APB and the TDR share one register space and every rule of this specification. When both
present an access in the same ``clk`` cycle, the APB access is served in that cycle and the
TDR access in the next.

Commands
--------

A command is a write to ``CMD``. It is validated in the access phase of that write and either
accepted or rejected on the access itself (``pslverr``, or ERROR in the TDR capture) and in
the ERROR register. No command is queued.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Allowed when
     - Ends with
   * - 1
     - START_LBIST
     - idle, every OCC ready
     - PASS, FAIL, ABORTED, TIMEOUT or ERROR
   * - 2
     - ENTER_COMPRESSION
     - idle, every OCC ready
     - PASS or TIMEOUT, or ABORTED
   * - 3
     - ENTER_BYPASS
     - idle, every OCC ready
     - PASS or TIMEOUT, or ABORTED
   * - 4
     - EXIT_TESTER
     - in a tester session, not busy
     - PASS, ERROR or TIMEOUT, or ABORTED
   * - 5
     - ABORT
     - busy
     - no status of its own
   * - 6
     - CLEAR_STATUS
     - always
     - no status of its own; clears RESULT, TIMEOUT_SOURCE, the sticky tester bits and
       ``IRQ.DONE`` at once

Every accepted command other than ABORT and CLEAR_STATUS ends in exactly one completion
status: ``STATUS.RESULT`` is written, ``BUSY`` falls and ``IRQ.DONE`` is set, all at the same
rising edge.

A rejected command changes nothing but the ERROR register. The checks run in the order of the
table below and the first that fails gives the code. The configuration checks apply only to
the commands marked.

.. list-table:: Rejection codes
   :header-rows: 1

   * - Code
     - Name
     - Rejects
     - Commands
   * - 1
     - BAD_ACCESS
     - an unmapped offset, a write to a read-only register, a write without all strobes
     - any transfer
   * - 2
     - LOCKED
     - a write to a configuration register while locked
     - any transfer
   * - 3
     - UNKNOWN_OPCODE
     - opcode 0 or 7 to 15
     - all
   * - 4
     - RESERVED_BITS
     - a set bit in ``CMD[31:4]``
     - all
   * - 5
     - BUSY
     - any command but ABORT and CLEAR_STATUS while BUSY
     - all
   * - 6
     - NOT_ALLOWED
     - START or ENTER outside idle, EXIT outside a tester session, ABORT while not busy
     - all
   * - 7
     - OCC_NOT_READY
     - START or ENTER while ``STATUS.OCC_READY`` is low
     - 1, 2, 3
   * - 8
     - SHIFT_LEN
     - L of 0 or above MAX_SHIFT
     - 1, 2
   * - 9
     - PATTERN_COUNT
     - P of 0
     - 1
   * - 10
     - STOP
     - ``STOP.EN`` with K not below P
     - 1
   * - 11
     - DOMAIN_MASK
     - no bit set, or a bit at or above NUM_DOMAIN
     - 1, 2, 3
   * - 12
     - PULSES
     - PULSES other than 1 or 2
     - 1, 2, 3
   * - 13
     - DIVIDER
     - D other than 1, 2, 4 or 8
     - 1
   * - 14
     - CAPTURE_TIMEOUT
     - CT of 0
     - 1, 2, 3
   * - 15
     - SEED
     - a seed of zero
     - 1

A write to ``ERROR`` with every strobe set clears it and is not itself rejected; one with
a strobe missing is rejected with BAD_ACCESS and clears nothing. Every rejection, and a power-on
program that fails a check, increments COUNT (saturating at 255) and sets CODE and SOURCE.

Abort
^^^^^

ABORT is accepted while BUSY reads 1 in its access phase, even if the running command would
have posted its own status at the end of that same cycle. The command then ends with ABORTED,
with one completion status and one interrupt, unless a time-out occurs while it stops, which
ends it with TIMEOUT instead. A run stops at once between shift pulses, or after the capture
handshake in progress has completed (the domains not yet requested are not requested), then
leaves test mode as at the end of a run. ABORT during ENTER_COMPRESSION, ENTER_BYPASS or
EXIT_TESTER lets the command run to its end and only replaces PASS with ABORTED, so ENTER ends
in its tester mode with the OCCs in test mode, and EXIT ends in IDLE with every OCC in
functional mode. ABORTED is posted within ``3 x (CT + 2) + 16`` cycles of the abort in a run,
and within ``SWITCH_TIMEOUT + 3 x (CT + 2) + 16`` cycles in the other commands. The MISR keeps
the value it had when the run stopped.

Time-outs and watchdog
^^^^^^^^^^^^^^^^^^^^^^

Every wait for OCC reports (entry to test mode, each request's done rising, each request's done
falling, exit from test mode) starts in the cycle after the controller changes the level and
ends in the cycle in which the synchronized report is seen; a report not seen within CT cycles
times out. One domain's handshake, from its request rising to the cycle in which the next
request may rise, therefore takes at most ``2 x (CT + 2)`` cycles. A clock switch is bounded by
SWITCH_TIMEOUT cycles. A switch needs at most four falling edges of each of the two clocks and
two ``clk`` cycles, so SWITCH_TIMEOUT covers a ``scan_clk`` of 2 MHz or faster. A wait that
runs out ends the command with TIMEOUT and ``TIMEOUT_SOURCE`` naming the lowest domain whose
report is missing, or the switch. A command reports the first time-out it met, and a time-out
in a tester session writes ``TIMEOUT_SOURCE`` at once. A time-out met before an ABORT still
ends the run with TIMEOUT, but an ABORT accepted in the cycle in which the command posts gives
ABORTED (see Abort). The watchdog posts TIMEOUT in cycle W exactly. A request that timed out is
withdrawn (its level falls), and the run leaves test mode as at the end of a run.

A run also has a watchdog, computed when START_LBIST is accepted from the configuration as

``W = (P + 1) x (L x D + 2 x S + 8) + (2 x P x N + 4) x (CT + 2) + 64``

where N is the number of domains in DOMAIN_MASK. A run not ended W cycles after its acceptance
ends with TIMEOUT and source 9. The computation takes at most 48 cycles, counted in W.

LBIST run
---------

START_LBIST runs P patterns of shift length L at divider D, with S settle cycles, capturing
the domains of DOMAIN_MASK with PULSES pulses each, in these steps:

#. Test mode. Wait until the codec clock mux reports ``clk`` selected (it does a few cycles
   after a core reset), then raise test mode to every OCC and wait until every OCC reports
   test mode with its functional gate closed. Each wait is bounded by CT; the first times out
   with source 8.
#. Seed. Load the PRPG with the seed and clear the MISR, in one cycle.
#. Shift phase f, for f = 0 to F, where F is P, or K + 1 with ``STOP.EN``.

   #. ``cut_scan_enable`` and the shift permit rise, and S cycles pass.
   #. L shift cycles take exactly L x D cycles. Shift j (j = 0 to L − 1) opens the shift gate
      of every OCC for one ``clk`` cycle, cycle (j + 1) x D − 1 of the phase, and advances the
      PRPG. Shift j's ``cut_clk`` edge comes S + (j + 1) x D ``clk`` edges after the edge at
      which ``cut_scan_enable`` rises, so the last shift's edge is the one at which
      ``cut_scan_enable`` falls. In phases 1 to F the MISR takes the masked chain outputs at
      every shift. Phase 0 does not compact, because the chains hold unknown state.
   #. Unless f is F, ``cut_scan_enable`` and the shift permit fall, S cycles pass, and the
      capture runs over the enabled domains in index order (see Capture). CAPTURES then
      counts one more.

#. Compare. RESULT is PASS if the MISR equals the signature and FAIL otherwise.
#. Functional mode. Lower test mode and wait until every OCC reports functional mode.
#. Post the completion status.

The comparison is made in every run, so a run with a stop pattern K compares the MISR after
pattern K's unload with the signature that software gave for that point. The MISR stays
readable after every run until the next START_LBIST. Software can find the first failing
pattern by halving the stop pattern against the model's intermediate signatures.

Cycle counts: from the cycle in which ``cut_scan_enable`` rises, the first shift of a phase is
at cycle S + D − 1 and the last at S + L x D − 1; ``cut_scan_enable`` falls in cycle S + L x D,
and the first capture request rises in cycle 2 x S + L x D. In the cycle after the last capture
handshake has ended, ``cut_scan_enable`` rises for the next phase. The capture part of a
pattern is bounded by ``2 x N x (CT + 2)`` cycles, but its length depends on the domain clocks.

PRPG and phase shifter
----------------------

The PRPG is a 64-bit register in Galois form with the primitive polynomial
``x^64 + x^61 + x^34 + x^9 + 1``. One step is:

* ``s'[0] = s[63]``
* ``s'[b] = s[b-1] ^ s[63]`` for b = 9, 34 and 61
* ``s'[b] = s[b-1]`` for every other b from 1 to 63

Chain i takes the XOR of three PRPG bits from the phase-shifter table below, on the value of
the register before the step: ``chain_si[i] = s[t0] ^ s[t1] ^ s[t2]``. The table was chosen by
a generator that checks that no two chains see the same sequence within 65,536 steps of each
other. The RTL table is generated from the same program and committed with it.

.. list-table:: Phase-shifter taps, chain: three PRPG bits
   :header-rows: 0

   * - 0: 45 52 54
     - 1: 15 44 57
     - 2: 11 14 42
     - 3: 3 21 61
     - 4: 30 31 63
     - 5: 15 53 56
     - 6: 25 45 47
     - 7: 26 30 61
   * - 8: 19 36 63
     - 9: 45 55 61
     - 10: 26 44 53
     - 11: 18 45 54
     - 12: 9 32 51
     - 13: 2 30 57
     - 14: 18 44 59
     - 15: 13 53 57
   * - 16: 25 31 44
     - 17: 16 18 38
     - 18: 38 47 57
     - 19: 6 8 35
     - 20: 5 23 51
     - 21: 1 37 62
     - 22: 14 29 41
     - 23: 28 41 50
   * - 24: 0 15 35
     - 25: 12 30 48
     - 26: 33 42 47
     - 27: 38 53 58
     - 28: 4 53 54
     - 29: 12 18 63
     - 30: 18 26 28
     - 31: 50 59 63
   * - 32: 11 46 55
     - 33: 7 20 21
     - 34: 13 25 47
     - 35: 16 23 43
     - 36: 3 29 34
     - 37: 11 20 62
     - 38: 13 25 58
     - 39: 17 33 60
   * - 40: 18 41 42
     - 41: 13 36 63
     - 42: 35 38 42
     - 43: 23 55 63
     - 44: 2 21 36
     - 45: 17 53 62
     - 46: 18 28 62
     - 47: 4 15 38
   * - 48: 5 9 33
     - 49: 7 52 63
     - 50: 39 50 59
     - 51: 11 38 57
     - 52: 3 49 58
     - 53: 0 55 58
     - 54: 18 59 61
     - 55: 7 25 35
   * - 56: 4 8 45
     - 57: 29 46 48
     - 58: 4 40 50
     - 59: 23 45 56
     - 60: 14 18 21
     - 61: 27 28 33
     - 62: 21 38 55
     - 63: 21 57 61
   * - 64: 10 37 60
     - 65: 3 36 61
     - 66: 33 41 49
     - 67: 6 55 61
     - 68: 32 43 47
     - 69: 15 17 57
     - 70: 19 27 53
     - 71: 4 33 51
   * - 72: 3 32 54
     - 73: 25 46 50
     - 74: 11 51 59
     - 75: 2 5 12
     - 76: 15 39 54
     - 77: 6 16 60
     - 78: 6 25 44
     - 79: 21 27 53
   * - 80: 17 20 39
     - 81: 43 45 55
     - 82: 0 19 23
     - 83: 11 24 60
     - 84: 6 23 43
     - 85: 17 47 63
     - 86: 14 32 60
     - 87: 17 21 50
   * - 88: 22 34 37
     - 89: 0 10 59
     - 90: 0 45 50
     - 91: 33 50 53
     - 92: 11 31 36
     - 93: 3 14 49
     - 94: 8 23 51
     - 95: 17 21 39
   * - 96: 44 56 62
     - 97: 11 18 43
     - 98: 6 7 39
     - 99: 16 34 42
     - 100: 18 32 45
     - 101: 32 44 59
     - 102: 10 27 58
     - 103: 5 36 44
   * - 104: 9 36 51
     - 105: 4 23 37
     - 106: 25 33 49
     - 107: 18 34 48
     - 108: 0 32 45
     - 109: 22 28 35
     - 110: 8 19 48
     - 111: 11 19 24
   * - 112: 16 28 33
     - 113: 5 36 58
     - 114: 4 5 49
     - 115: 30 33 54
     - 116: 12 34 61
     - 117: 28 40 52
     - 118: 11 23 43
     - 119: 4 46 51
   * - 120: 15 20 57
     - 121: 12 23 29
     - 122: 3 38 62
     - 123: 19 56 61
     - 124: 25 30 41
     - 125: 8 12 54
     - 126: 11 39 62
     - 127: 7 12 60
   * - 128: 3 42 50
     - 129: 19 37 50
     - 130: 10 22 63
     - 131: 3 12 20
     - 132: 0 50 53
     - 133: 37 45 49
     - 134: 20 26 51
     - 135: 10 25 48
   * - 136: 3 21 58
     - 137: 34 47 62
     - 138: 1 41 62
     - 139: 9 24 57
     - 140: 2 16 19
     - 141: 20 42 54
     - 142: 4 7 36
     - 143: 5 47 61
   * - 144: 39 51 59
     - 145: 28 39 62
     - 146: 42 53 62
     - 147: 31 40 59
     - 148: 0 9 52
     - 149: 25 32 59
     - 150: 12 23 60
     - 151: 14 18 22
   * - 152: 9 42 52
     - 153: 22 36 43
     - 154: 44 49 60
     - 155: 13 33 35
     - 156: 21 38 43
     - 157: 3 9 58
     - 158: 19 20 56
     - 159: 8 12 22
   * - 160: 0 56 60
     - 161: 0 5 53
     - 162: 0 9 15
     - 163: 33 48 57
     - 164: 8 22 48
     - 165: 12 24 50
     - 166: 27 43 63
     - 167: 16 53 55
   * - 168: 39 49 53
     - 169: 29 31 36
     - 170: 26 55 57
     - 171: 21 22 59
     - 172: 12 53 54
     - 173: 39 43 59
     - 174: 16 34 51
     - 175: 28 29 45
   * - 176: 32 40 52
     - 177: 9 12 55
     - 178: 7 20 50
     - 179: 7 30 37
     - 180: 14 26 55
     - 181: 6 26 32
     - 182: 16 48 62
     - 183: 18 53 62
   * - 184: 36 48 61
     - 185: 6 9 19
     - 186: 13 20 53
     - 187: 12 33 35
     - 188: 11 12 42
     - 189: 3 7 10
     - 190: 16 45 51
     - 191: 5 39 49
   * - 192: 31 53 60
     - 193: 16 36 52
     - 194: 11 47 53
     - 195: 10 32 61
     - 196: 2 36 59
     - 197: 6 8 32
     - 198: 27 45 50
     - 199: 34 51 56
   * - 200: 44 47 54
     - 201: 38 45 52
     - 202: 34 35 60
     - 203: 12 27 58
     - 204: 5 35 63
     - 205: 30 57 61
     - 206: 2 40 49
     - 207: 25 38 48
   * - 208: 1 50 59
     - 209: 1 29 48
     - 210: 13 17 52
     - 211: 30 36 54
     - 212: 14 16 19
     - 213: 9 54 55
     - 214: 10 16 53
     - 215: 0 26 55
   * - 216: 14 21 33
     - 217: 6 35 40
     - 218: 22 35 39
     - 219: 35 37 42
     - 220: 18 42 63
     - 221: 1 28 46
     - 222: 9 31 47
     - 223: 8 15 35
   * - 224: 51 57 61
     - 225: 4 28 52
     - 226: 17 32 43
     - 227: 41 47 55
     - 228: 34 38 52
     - 229: 23 33 43
     - 230: 6 21 55
     - 231: 9 21 53
   * - 232: 31 51 54
     - 233: 35 40 56
     - 234: 27 28 52
     - 235: 12 27 61
     - 236: 1 56 57
     - 237: 5 10 39
     - 238: 8 35 52
     - 239: 21 32 37
   * - 240: 8 35 63
     - 241: 17 33 56
     - 242: 5 50 63
     - 243: 1 12 17
     - 244: 16 47 58
     - 245: 17 22 54
     - 246: 1 38 41
     - 247: 11 13 58
   * - 248: 10 35 49
     - 249: 15 25 41
     - 250: 26 43 44
     - 251: 5 47 60
     - 252: 5 6 19
     - 253: 0 14 61
     - 254: 14 16 60
     - 255: 11 40 54

In LBIST the PRPG steps once per shift, with no injection, and keeps running from one phase
to the next. It is loaded from the seed only in the Seed step.

Masks, compactor and MISR
-------------------------

Chain i is masked when ``CHAIN_MASK`` bit i is set, or, in compression mode with
``PATTERN_MASK_EN``, when bit i of the per-pattern mask is set. A masked chain contributes 0
to the compactor and the MISR. Bypass mode uses no mask.

The MISR is a 64-bit register in Galois form with the primitive polynomial
``x^64 + x^4 + x^3 + x + 1``. Its input bit b is the XOR of the masked outputs of every chain
i with ``i mod 64 = b``. One step is:

* ``m'[0] = m[63] ^ in[0]``
* ``m'[b] = m[b-1] ^ m[63] ^ in[b]`` for b = 1, 3 and 4
* ``m'[b] = m[b-1] ^ in[b]`` for every other b from 1 to 63

The chain outputs that a shift compacts are those before the shift's clock edge, so the first
shift of a phase compacts the last flop of each chain as the capture left it.

Tester modes
------------

ENTER_COMPRESSION and ENTER_BYPASS switch the codec clock to ``scan_clk`` (bounded by
SWITCH_TIMEOUT) and then raise test mode to every OCC (bounded by CT). When both have completed
the command ends with PASS and MODE becomes COMPRESSION or BYPASS. If the switch times out, the
mux select returns to ``clk`` and the command ends with TIMEOUT (source 8) in IDLE. If the OCC
entry times out, test mode is lowered (with the functional-mode wait bounded by CT), the codec
clock returns to ``clk``, and the command ends with TIMEOUT naming the domain, in IDLE. Should
that switch back time out as well, TIMEOUT is still posted. After either time-out the mux drops
its ``scan_clk`` side at the edge that posts TIMEOUT, without waiting for a ``scan_clk`` edge,
and takes ``clk``, so the next command runs on ``clk`` even when ``scan_clk`` has stopped. A
``scan_clk`` that restarts in the last few cycles of the bound can have one codec clock pulse
cut short then, which reaches no chain because the codec is idle and every shift gate closed.

A tester capture in progress when EXIT_TESTER is accepted ends first (the domains not yet
requested are not requested), within ``2 x N x (CT + 2)`` cycles. EXIT_TESTER then switches the
codec clock back to ``clk``. If that switch times out (for example because ``scan_clk`` is
stopped), the select stays on ``scan_clk``, the command ends with TIMEOUT (source 8) and the
session stays in its mode; a core reset always ends it. Once the switch has completed, MODE
becomes IDLE, test mode is lowered to every OCC and the command waits for every OCC to report
functional mode. It ends with TIMEOUT if that wait runs out, with ERROR if TESTER_PROTOCOL or
TESTER_TIMEOUT is set when the exit completes, and with PASS otherwise.

In a tester session the tester owns ``scan_clk``, ``scan_en`` and the channels, and
``cut_scan_enable`` follows ``scan_en``. A shift phase is a run of ``scan_clk`` rising edges
with ``scan_en`` high. An edge with ``scan_en`` low shifts nothing and returns the phase
counter to the start of a phase.

Compression mode
^^^^^^^^^^^^^^^^

A shift phase in compression mode has three parts, counted in edges with ``scan_en`` high:

#. Mask preamble, PREAMBLE_LEN edges, only with ``PATTERN_MASK_EN``. At preamble edge c,
   per-pattern mask bit ``c x NUM_SCAN_IN + k`` takes ``scan_in[k]`` for every channel k for
   which that bit exists.
#. Initialization, INIT_LEN edges. At the first the PRPG takes the injection vector alone
   (the register is treated as zero); at each later one it steps and takes the injection
   vector.
#. Chain shift, L edges. Each shifts every chain by one, with ``chain_si`` from the phase
   shifter on the PRPG value before the edge, and then the PRPG steps and takes the injection
   vector.

After the L-th chain-shift edge the counter returns to the start of a phase. The PRPG holds
at preamble edges. The phase counter and the PRPG advance at every edge with ``scan_en`` high
even while the shift permit is low (after a tester-protocol error), and only the shift gates
stay closed. The chain shift
gates stay closed during the preamble and the initialization. The per-pattern mask loaded in
a phase applies to that phase's unload and holds until the next preamble. It is zero after a
core reset.

The injection vector XORs channel k into PRPG bit ``floor(64 x k / NUM_SCAN_IN)``, one bit per
channel. In the default build (four channels) these are bits 0, 16, 32 and 48. The
injectors are spread this evenly so that the INIT_LEN initialization edges reach every one of
the 64 register bits (the reachable space has rank 64 for every NUM_SCAN_IN).

Every chain load is therefore a linear function over GF(2) of the channel bits of the phase's
initialization and chain-shift edges, and a test cube's care bits can be solved onto channel
bits by Gaussian elimination.

The compactor XORs the masked output of every chain i onto channel ``i mod NUM_SCAN_OUT`` into
the scan-out register, which takes a new value at every codec clock edge in a tester session.
The value on ``scan_out`` after an edge is therefore the compaction of the chain outputs before
that edge, with the per-pattern mask as it stood before that edge (at preamble edge c, rows 0
to c − 1 new and the rest old): after chain-shift edge j it is formed from what the chains
showed before edge j. In chain i of length ``len_i`` that is the captured bit of flop ``len_i −
1 − j`` while ``j < len_i``, and a bit loaded in the same phase after that.

Bypass mode
^^^^^^^^^^^

The chains form NUM_PATH paths. Path p holds chains p, p + NUM_PATH, p + 2 x NUM_PATH and so
on, in that order: ``scan_in[p]`` feeds the first chain, the output of each chain feeds the
next, and the output of the last reaches ``scan_out[p]`` through the scan-out register.
Channels ``scan_out[p]`` for p at or above NUM_PATH are driven low. Every ``scan_clk`` edge
with ``scan_en`` high shifts every chain.

Outside the tester modes ``scan_out`` is low from the first codec clock edge after the mode
ends.

Tester capture
^^^^^^^^^^^^^^

The controller watches ``scan_en`` through a two-flop synchronizer in ``clk``. When it sees
``scan_en`` fall, it drops the shift permit, waits S cycles and runs the capture over the
enabled domains exactly as in LBIST. The permit rises again after the last handshake, once
``scan_en`` is seen low. After a tester-protocol error the permit stays low until ``scan_en``
is seen low, and after a capture time-out in a tester session it stays low for the rest of the
session. The tester must keep ``scan_en`` low for at least ``S + 8 + 2 x N x (CT + 2)`` ``clk``
cycles after it lowers it, and it should stop ``scan_clk`` low or keep it running during that
time. If ``scan_en`` is seen high before the capture has ended, TESTER_PROTOCOL is set and the
domains not yet requested are not requested; a rise seen in the S settle cycles before the
first request cancels that capture entirely. A capture that times out requests no further
domains. CAPTURES counts the tester captures of the session; it is cleared when START_LBIST or
ENTER is accepted. A capture handshake that times out sets TESTER_TIMEOUT and TIMEOUT_SOURCE,
and its request is withdrawn.

Capture and OCCs
----------------

Each OCC drives ``cut_clk[d]`` as the OR of two gated clocks: ``dom_clk[d]`` through a
latch-based functional gate, and the codec clock through a latch-based shift gate. Each
enable is taken into its latch only while that gate's clock is low, so the OR never glitches.
In functional mode the functional gate is open and the shift gate closed, so ``cut_clk[d]``
is ``dom_clk[d]``. In test mode the functional gate opens only for capture pulses, and the
shift gate only on shift cycles, when the shift permit is high. The two enables are never
high together.

The shift gate enable is the AND of the shift permit and the codec's shift enable: the shift
strobe in LBIST, ``scan_en`` in a chain-shift part in compression mode, and ``scan_en`` in
bypass mode.

The controller and an OCC talk by levels, each synchronized into the other clock by two
flops. Test mode (controller to OCC) closes the functional gate; the OCC reports test mode
once its gate is closed, and reports functional mode once it has opened it again after test
mode fell. A capture is a four-phase handshake: the controller raises the request, the OCC
gives the pulses and raises done, the controller lowers the request, the OCC lowers done.
The controller serves one domain at a time in index order.

.. list-table:: OCC rules
   :header-rows: 1

   * - Rule
     - Value
   * - pulses per request
     - exactly PULSES (1 or 2), at consecutive rising edges of ``dom_clk[d]``, each a full
       ``dom_clk`` pulse
   * - first pulse
     - at the third or fourth rising edge of ``dom_clk[d]`` after the request rises
   * - done
     - rises at the first rising edge of ``dom_clk[d]`` after the last pulse
   * - stopped domain clock
     - the OCC holds where it is; the controller's wait times out and the request falls. The
       functional gate's enable is gated by the request level itself, so a request withdrawn
       while the clock is stopped gives no pulse and no done when the clock restarts. The
       permit rule of Tester capture keeps the shift gates closed after such a time-out as well
   * - reset
     - asserts without a clock, releases two ``dom_clk`` edges after ``rst_n`` rises

With two pulses the first launches and the second captures one period of the domain's own
clock later. That is the at-speed transition test and the power-on default. With one pulse
the launch is the last shift, so the capture is a static (stuck-at) test only. Paths between
domains are not tested at speed, but the order of the captures is fixed, so the model can
predict what they capture.

Power-on program
----------------

At the end of the first ``clk`` cycle after a core reset, ``autostart`` is sampled into
``POWERON.AUTOSTART``. If it is high, the configuration registers are loaded from the ``por_``
ties (PULSES 2, ``STOP.EN`` 0, ``PATTERN_MASK_EN`` 0, the stop pattern unchanged) and
START_LBIST is issued with source power-on. The power-on program is checked like START_LBIST
with codes 8 to 15 only: OCC_NOT_READY is not checked, because the OCC reports are still
settling in that cycle, and the Test mode step waits for every OCC as in any run, so a domain
that never reports ends the run with TIMEOUT naming it. In that first cycle a command is
rejected as BUSY and a configuration write as LOCKED, except ABORT, which ends the power-on run
with ABORTED, and CLEAR_STATUS. BUSY reads 1 from that first cycle on, also in a read whose
setup phase ended at the last reset edge. An APB access in that first cycle is applied to ERROR
before the power-on program's own record. A power-on program that fails a check ends with ERROR
and its code in the ERROR register, with SOURCE 2. When the power-on run posts its status,
``lbist_done`` rises, and ``lbist_pass`` with it if the status is PASS, at the rising edge
that writes ``STATUS.RESULT`` and sets ``IRQ.DONE``. Both hold until the next core reset.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting point
     - Outcome
   * - APB and TDR access in the same cycle
     - APB served in that cycle, TDR in the next
   * - ABORT in the cycle in which the command would end
     - ABORTED (see Abort)
   * - ABORT after BUSY has fallen
     - rejected, NOT_ALLOWED
   * - command while BUSY
     - rejected, BUSY
   * - CLEAR_STATUS in the cycle a completion posts
     - the clear applies first, the completion then sets RESULT and ``IRQ.DONE``
   * - write of 1 to ``IRQ.DONE`` in the cycle a completion posts
     - ``IRQ.DONE`` stays set
   * - write to ``ERROR`` in the cycle a TDR rejection would be recorded
     - cannot happen: the TDR access is served in the next cycle, after the clear
   * - configuration write in the cycle a command is accepted
     - cannot happen: one access per cycle
   * - command in the first cycle after reset with ``autostart`` high
     - BUSY, except ABORT and CLEAR_STATUS (see Power-on program)
   * - TDR update while READY is low
     - dropped, ERROR set
   * - core reset during a TDR handshake
     - request withdrawn, READY low until the reset has ended and the acknowledge is low
   * - ``scan_en`` rises during a tester capture
     - TESTER_PROTOCOL, remaining domains cancelled, shift gates closed until ``scan_en`` is
       seen low
   * - EXIT_TESTER during a tester capture
     - the capture in progress ends first (domains not yet requested are not requested), then
       the switch
   * - ABORT during ENTER or EXIT
     - the command runs to its end; ABORTED replaces PASS
   * - configuration write in the first cycle after reset with ``autostart`` high
     - rejected, LOCKED
   * - domain clock stops during a capture
     - TIMEOUT naming the domain; the request falls

Bounds
------

.. list-table::
   :header-rows: 1

   * - Item
     - Bound
   * - TDR access, Update-DR to READY
     - 8 ``tck`` cycles and 10 ``clk`` cycles at most
   * - rejection of a malformed command
     - in the access phase of its write (APB), or in the ``clk`` cycle in which the TDR
       access is served; ERROR register one cycle later; always within 64 ``clk`` cycles
   * - shift phase
     - exactly L x D cycles
   * - capture of one domain
     - 2 x (CT + 2) cycles at most
   * - clock switch
     - SWITCH_TIMEOUT cycles at most
   * - abort to ABORTED
     - 3 x (CT + 2) + 16 cycles at most in a run, SWITCH_TIMEOUT + 3 x (CT + 2) + 16 in the
       other commands
   * - run
     - the watchdog W
