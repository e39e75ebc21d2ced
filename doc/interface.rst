Reedling-MBIST interface specification
======================================

Reedling-MBIST tests, diagnoses and repairs up to 64 SRAM instances from one core clock.
You program it through an APB4 slave or through the proprietary REGACC data register of an
IEEE 1149.1 TAP. Both reach the same register space. A run tests one or more groups of
memories with a march program. Every memory of a group runs the same program in lockstep,
and every memory has its own comparator lane. Miscompares become fail records in a
deduplicating fail log and fail events for the built-in redundancy analysis. Repairs come
from an eFuse image, from the analysis, or from both, and are shifted into the collars
through the soft-repair chain.

This page specifies what is seen at the ports and registers.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_MEM``
     - 64
     - Number of memories (1 to 64)
   * - ``MEM_TABLE``
     - ``DEFAULT_MEM_TABLE``
     - Per memory: depth (words, a multiple of the column-mux factor, at most 16,384),
       width (1 to 144 bits), column-mux factor (1, 2, 4, 8 or 16), collar mode
       (parallel or serial), default token weight, default group
   * - ``NUM_SLOT``
     - 8
     - Number of groups that can run at once (1 to 8)
   * - ``FIFO_DEPTH``
     - 64
     - Fail-log entries (a power of two, 4 to 64)
   * - ``UCODE_DEPTH``
     - 32
     - Microcode elements (a power of two, 4 to 32)
   * - ``HAS_BIRA``
     - 1
     - Redundancy analysis built (define ``RL_NO_BIRA`` clears it)
   * - ``HAS_SERIAL``
     - 1
     - Serial collar path built (define ``RL_NO_SERIAL`` clears it)
   * - ``HAS_TAP``
     - 1
     - TAP built (define ``RL_NO_TAP`` clears it)

A memory's row address is its word address shifted right by log2 of the column-mux factor
M, and its column address is the low log2(M) bits. Bit b at column address c sits in
physical column b x M + c. The number of rows is depth / M.

``DEFAULT_MEM_TABLE`` gives memory m the kind m mod 8 below and group m mod 8.

.. list-table::
   :header-rows: 1

   * - Kind
     - Depth
     - Width
     - Column-mux factor
     - Collar
     - Token weight
   * - 0
     - 4,096
     - 32
     - 4
     - parallel
     - 2
   * - 1
     - 1,024
     - 72
     - 4
     - parallel
     - 3
   * - 2
     - 16,384
     - 39
     - 8
     - parallel
     - 4
   * - 3
     - 256
     - 144
     - 2
     - parallel
     - 5
   * - 4
     - 2,048
     - 64
     - 8
     - serial
     - 1
   * - 5
     - 512
     - 16
     - 2
     - serial
     - 1
   * - 6
     - 64
     - 21
     - 1
     - parallel
     - 1
   * - 7
     - 128
     - 8
     - 16
     - serial
     - 1

Ports
-----

Every port is synchronous to ``clk`` except the TAP pins. Per-memory ports are packed
arrays indexed by memory number. Data buses are 144 bits wide for every memory, and bits at
or above a memory's width are driven 0 and ignored on input.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 425 MHz target
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous assertion, synchronized inside
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, bit 0 must be 1 (privileged) for writes
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - APB4 response
   * - ``tck``, ``tms``, ``tdi``, ``trst_n``
     - in
     - 1 each
     - TAP, ``trst_n`` asynchronous, active low
   * - ``tdo``, ``tdo_en``
     - out
     - 1 each
     - TAP data out and its enable (high in Shift-IR and Shift-DR), changing on the falling
       edge of ``tck``
   * - ``fuse_req``, ``fuse_addr``
     - out
     - 1, 8
     - eFuse word read request and word address
   * - ``fuse_ack``, ``fuse_rdata``
     - in
     - 1, 32
     - eFuse acknowledge and data, sampled when ``fuse_ack`` is high
   * - ``rec_valid``, ``rec_data``
     - out
     - 1, 64
     - Fail-record stream
   * - ``rec_ready``
     - in
     - 1
     - Fail-record stream ready
   * - ``autostart``
     - in
     - 1
     - Start the power-on sequence when the core leaves reset
   * - ``done``
     - out
     - 1
     - Power-on sequence finished, verdicts valid
   * - ``busy``
     - out
     - 1
     - A command is queued or running, the steps of the power-on sequence included
   * - ``irq``
     - out
     - 1
     - Interrupt, level, see ``IRQ_STATUS``
   * - ``mem_fail``
     - out
     - NUM_MEM
     - Memory failed a compare in its last run
   * - ``mem_verdict``
     - out
     - NUM_MEM x 3
     - Per-memory verdict code
   * - ``repair_busy``
     - out
     - 1
     - The repair chain is shifting
   * - ``repair_chain_out``
     - out
     - 1
     - Serial output of the last collar of the repair chain
   * - ``func_ce``, ``func_we``
     - in
     - NUM_MEM each
     - Functional port enables
   * - ``func_addr``, ``func_wdata``
     - in
     - NUM_MEM x 14, x 144
     - Functional address and write data
   * - ``func_rdata``
     - out
     - NUM_MEM x 144
     - Functional read data
   * - ``sram_ce``, ``sram_we``
     - out
     - NUM_MEM each
     - SRAM enable and write enable
   * - ``sram_addr``, ``sram_wdata``
     - out
     - NUM_MEM x 14, x 144
     - SRAM address and write data
   * - ``sram_rdata``
     - in
     - NUM_MEM x 144
     - SRAM read data, valid in the cycle after the read is sampled
   * - ``sram_spare_row_en``, ``sram_spare_row``
     - out
     - NUM_MEM x 2, x 2 x 14
     - Spare-row enables and the rows they replace
   * - ``sram_spare_col_en``, ``sram_spare_col``
     - out
     - NUM_MEM x 2, x 2 x 12
     - Spare-column enables and the physical columns they replace

The SRAM port is a single-port synchronous interface. ``sram_ce``, ``sram_we``,
``sram_addr`` and ``sram_wdata`` are sampled on the rising edge of ``clk``. The read data
must be on ``sram_rdata`` in the following cycle. While a memory is not part of a running
group, its SRAM port follows its functional port combinationally and ``func_rdata``
follows ``sram_rdata``. While it is under test, functional accesses are ignored and
``func_rdata`` is undefined. An enabled spare row replaces the whole row it names, and an
enabled spare column replaces the physical column it names, in every row. A cell on both is
served by the spare row.

Clocks and resets
-----------------

The core clock runs the APB slave, the collars and every unit. TCK runs only the TAP
controller, its instruction register and the shift stage of the REGACC register.

.. list-table::
   :header-rows: 1

   * - Reset
     - Source
     - Effect
   * - Core reset
     - ``rst_n`` low
     - Every core register returns to its reset value, active repairs and the
       defective-spare flags are cleared, the collars return to functional mode, queued
       and running commands are lost without a completion record. ``pready`` is low while
       the core is in reset, so no APB transfer completes. ``fuse_req`` stays low. The TAP
       keeps running. REGACC captures report core-not-ready and its updates are discarded.
       When the reset ends, a request level left by the TAP during the reset is discarded
       and no access is performed for it.
   * - Soft reset
     - ``SOFT_RESET`` command
     - Clears run state, the fail log and its counters, pass/fail flags, the tested flags,
       verdicts and the loaded fuse image. The two log holding registers keep their
       content. Keeps the register file (lanes, microcode, options, ``CTRL``,
       ``IRQ_ENABLE`` and ``IRQ_STATUS``), the completion-status FIFO, the error register,
       the repairs active in the collars and the defective-spare flags. The command
       completes with ``OK``.
   * - TAP reset
     - Test-Logic-Reset state, or ``trst_n`` low
     - Resets the TAP controller, its instruction register (to IDCODE) and its shift
       stage. ``trst_n`` acts asynchronously, so it works with TCK stopped. A command
       issued through the TAP that is queued or running ends with ``ABORTED``. Commands
       issued over APB and the core-side TAP log holding register are not affected. A
       TAP access in flight when the TAP is reset is either completed once or not at all,
       never twice.

A soft reset also clears the merged image (``IMAGE_LEN`` reads 0) and discards a record
waiting on ``rec_data``, so ``rec_valid`` falls without a transfer. It does not start the
power-on sequence again. ``done`` keeps its value while ``mem_verdict`` returns to not
tested.

The first APB access after the core leaves reset may start in the first cycle after
``rst_n`` has been synchronized. Its ``pready`` is then the first that goes high. Every APB
transfer has wait states, and their number is not fixed. A command write completes within
64 cycles of its setup phase. A transfer that is still waiting when the core reset is
asserted completes after the reset ends, as if it had started then, so a read returns the
reset value and a write is performed.

Register map
------------

All registers are 32 bits. Offsets are byte addresses. Reserved bits read 0 and are
ignored on write, except in ``CMD``, where a reserved bit that is set rejects the command
(see Commands). RW registers take byte strobes. WO registers read 0. A WC register is
cleared whole by any write, whatever its data and strobes. In a RW1C register, a write of
1 clears the bit, and the byte strobe of that bit must be set. A write needs
``pprot[0] = 1``, and a write to a WO register (``CMD``, ``ABORT``, ``CSTAT_POP``,
``LOG_POP``) needs all of ``pstrb``. Any access to an unmapped offset, a write to an RO
register, an unprivileged write, or a write to a WO register without all strobes completes
with ``pslverr``, records ``BAD_ADDRESS`` in the error register and changes nothing else.
A read of an unmapped offset returns 0. A write to a locked register completes with
``pslverr``, records ``LOCKED`` in the error register and changes nothing else. An
unprivileged write to a locked register is reported as ``BAD_ADDRESS``. The "Lock" column
marks the registers locked from the acceptance of a command until the last queued or
running command has ended (the autostart sequence included). A write performed in the cycle
in which the last command posts its record is still locked, and one performed in the next
cycle is not.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Lock
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     -
     - 0x524C01xx
     - [31:16] 0x524C, [15:8] version 1, [0] rl_bira built, [1] serial collar built,
       [2] TAP built
   * - 0x004
     - ``BUILD``
     - RO
     -
     - build
     - [6:0] NUM_MEM, [11:8] NUM_SLOT, [22:16] FIFO_DEPTH, [29:24] UCODE_DEPTH
   * - 0x008
     - ``CTRL``
     - RW
     -
     - 0
     - [0] stream enable
   * - 0x00C
     - ``CMD``
     - WO
     -
     -
     - Command word, see Commands
   * - 0x010
     - ``ABORT``
     - WO
     -
     -
     - [0] write 1 to abort
   * - 0x014
     - ``STATUS``
     - RO
     -
     - 0
     - [0] command running, [3:1] commands queued, [4] locked, [5] completion record
       available, [6] a record can be popped (fail log not empty and ``CTRL[0]`` clear),
       [7] log overflow (sticky), [8] power-on sequence done, [9] power-on sequence running
   * - 0x018
     - ``CSTAT``
     - RO
     -
     - 0
     - Head of the completion-status FIFO: [7:0] sequence number, [11:8] opcode,
       [13:12] source (0 APB, 1 TAP, 2 power-on sequence), [15] valid, [23:16] status code.
       It reads 0 while the FIFO is empty
   * - 0x01C
     - ``CSTAT_POP``
     - WO
     -
     -
     - Any write removes the head of the completion-status FIFO. A write while the FIFO is
       empty does nothing
   * - 0x020
     - ``ERROR``
     - WC
     -
     - 0
     - [7:0] code of the last rejected access or command, [23:8] count of rejections (every
       rejected command, locked write and bad-address error, saturating at 65,535).
       Completion codes such as ``FUSE_CRC`` are not recorded here. Any write clears the
       register
   * - 0x024
     - ``IRQ_STATUS``
     - RW1C
     -
     - 0
     - [0] completion record posted, [1] command or access rejected, [2] log overflow
       (set when the overflow flag rises). Writing 1 clears a bit
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     -
     - 0
     - [2:0] enables for ``IRQ_STATUS``. ``irq`` is the OR of the enabled status bits,
       registered, so it follows them one cycle later
   * - 0x030
     - ``BUDGET``
     - RW
     - yes
     - 0x3FF
     - [9:0] power-token budget
   * - 0x034
     - ``WATCHDOG``
     - RW
     - yes
     - 0xFFFFFFFF
     - Cycles a run may take before it ends with ``TIMEOUT``
   * - 0x038
     - ``HOLD_TIMEOUT``
     - RW
     - yes
     - 0x0400
     - [15:0] cycles the groups may hold on a full fail log before records are dropped
   * - 0x03C
     - ``PAUSE``
     - RW
     - yes
     - 16
     - [23:0] cycles of one pause operation
   * - 0x040
     - ``PROG_LEN``
     - RW
     - yes
     - 1
     - [5:0] number of microcode elements in the program (1 to UCODE_DEPTH)
   * - 0x044
     - ``LOG_COUNT``
     - RO
     -
     - 0
     - [6:0] records in the fail log
   * - 0x048
     - ``DROP_COUNT``
     - RO
     -
     - 0
     - Failing observations dropped (saturates at 0xFFFFFFFF)
   * - 0x050
     - ``LOG_POP``
     - WO
     -
     -
     - Any write moves the log head into this source's holding register. The write does
       nothing while ``CTRL[0]`` is set
   * - 0x054
     - ``LOG_LO``
     - RO
     -
     - 0
     - Holding register, record bits 31:0
   * - 0x058
     - ``LOG_HI``
     - RO
     -
     - 0
     - Holding register, record bits 63:32
   * - 0x05C
     - ``LOG_VALID``
     - RO
     -
     - 0
     - [0] the holding register holds a record. A pop from an empty log clears the bit,
       and ``LOG_LO`` and ``LOG_HI`` keep their content
   * - 0x060, 0x064
     - ``FAIL_LO``, ``FAIL_HI``
     - RO
     -
     - 0
     - Pass/fail flags of memories 0 to 31 and 32 to 63, as on ``mem_fail`` (1 = failed
       a compare in the last run that included the memory)
   * - 0x068, 0x06C
     - ``TESTED_LO``, ``TESTED_HI``
     - RO
     -
     - 0
     - Memories 0 to 31 and 32 to 63 that have been in a run since the last core or soft
       reset (1 = tested). A bit is set when a run that includes the memory's enabled lane
       starts, also when that run is later aborted
   * - 0x080 + 4n
     - ``VERDICT[n]``
     - RO
     -
     - 0
     - n = 0 to 7. Memory 8n + k in bits [4k+2:4k]
   * - 0x0C0
     - ``REPAIR_SEL``
     - RW
     -
     - 0
     - [5:0] memory whose active repair word and defective-spare flags are shown. A
       number at or past NUM_MEM shows 0 in ``REPAIR_LO``, ``REPAIR_HI`` and
       ``SPARE_DEFECT``
   * - 0x0C4, 0x0C8
     - ``REPAIR_LO``, ``REPAIR_HI``
     - RO
     -
     - 0
     - Active repair word of the selected memory, bits 31:0 and 55:32
   * - 0x0CC
     - ``FUSE_STATUS``
     - RO
     -
     - 0
     - [0] a fuse image is loaded and valid
   * - 0x0D0
     - ``IMAGE_INDEX``
     - RW
     -
     - 0
     - [7:0] word of the merged image to read
   * - 0x0D4
     - ``IMAGE_DATA``
     - RO
     -
     - 0
     - Word ``IMAGE_INDEX`` of the last merged image, 0 at or past ``IMAGE_LEN``. It
       follows ``IMAGE_LEN`` one cycle later
   * - 0x0D8
     - ``IMAGE_LEN``
     - RO
     -
     - 0
     - [7:0] words in the last merged image (3 per entry plus 2). It reads 0 after a core
       or soft reset, and from the activation of an apply until that apply's image is
       complete, so an apply aborted in between leaves it at 0 (see eFuse image and repair)
   * - 0x0DC
     - ``SPARE_DEFECT``
     - RO
     -
     - 0
     - Defective-spare flags of the memory selected by ``REPAIR_SEL``: [0] spare row 0,
       [1] spare row 1, [2] spare column 0, [3] spare column 1 (1 = defective)
   * - 0x100 + 4i
     - ``LANE[i]``
     - RW
     - yes
     - table
     - i = 0 to NUM_MEM-1. [3:0] group, [4] enable (reset 1), [11:8] token weight. Group
       and weight reset to the memory's table entry
   * - 0x200 + 8e
     - ``UCODE_OPS[e]``
     - RW
     - yes
     - 0
     - e = 0 to UCODE_DEPTH-1. Operation k of element e in bits [4k+3:4k]
   * - 0x204 + 8e
     - ``UCODE_CTL[e]``
     - RW
     - yes
     - 0
     - [1:0] order, [3:2] scheme, [6:4] background, [9:7] background select,
       [10] serial shift direction (1 = right)

Offsets of ``LANE`` and ``UCODE`` entries past the built sizes are unmapped. The TAP
reaches the same registers. ``LOG_LO``, ``LOG_HI`` and ``LOG_VALID`` read the holding
register of the source that reads them (APB or TAP).

The register file performs one access at a time, whichever port it comes from, and leaves
the cycle after each access idle. Every access therefore sees the effects of the accesses
performed before it, the lock and the command checks included. ``ERROR`` is changed only by
accesses, so a clear and a new error take effect in the order of their accesses. A write
that clears an ``IRQ_STATUS`` bit in the cycle in which its event sets it leaves the bit
set. ``IRQ_STATUS[2]`` is set when the overflow flag rises. Once you have cleared it, it is
set again only after ``CLEAR_LOG`` or a soft reset has cleared the flag and a record has
been dropped again.

Both ports share the completion-status FIFO. A ``CSTAT_POP`` removes the record that is the
head when the pop is performed, which is not the record that its port read last when the
other port has popped in between.

Commands
--------

A write to ``CMD`` submits a command. The command is validated when it is written. A valid
command is queued (up to 4 commands) and later runs. A malformed command never enters the
queue. Its write completes with ``pslverr`` (for the TAP, the error flag of the access)
within 64 core cycles of the write's setup phase (for the TAP, of its arrival in the core
domain), and its code goes into ``ERROR`` and raises ``IRQ_STATUS[1]``. A rejected command
posts no completion record.

.. list-table::
   :header-rows: 1

   * - Opcode [3:0]
     - Command
     - Arguments
   * - 0x1
     - ``RUN``
     - [19:4] group mask, [21:20] program (0 microcode, 1 March C-, 2 DiagRSMarch),
       [24:22] retest count (0 to 7), [25] fail-log policy (0 drop on full,
       1 hold on full), [31:26] reserved
   * - 0x2
     - ``FUSE_LOAD``
     - [31:4] reserved
   * - 0x3
     - ``REPAIR_APPLY``
     - [4] 0 fuse image only, 1 fuse image merged with the analysis; [31:5] reserved
   * - 0x4
     - ``CLEAR_LOG``
     - [31:4] reserved
   * - 0x5
     - ``SOFT_RESET``
     - [31:4] reserved

Validation checks, in this order, and the first failing check gives the code:

.. list-table::
   :header-rows: 1

   * - Check
     - Code
   * - Opcode is one of the above
     - ``BAD_OPCODE`` (0x20)
   * - Reserved bits are 0
     - ``RESERVED_SET`` (0x21)
   * - ``RUN``: the group mask is not empty and every group in it has an enabled lane
     - ``BAD_GROUP`` (0x22)
   * - ``RUN``: program is 0, 1 or 2; with program 0, ``PROG_LEN`` is 1 to UCODE_DEPTH,
       elements 0 to ``PROG_LEN``-1 are legal, and none of them has two or more writes when
       the mask holds a serial group
     - ``BAD_PROGRAM`` (0x23)
   * - ``RUN``: every group in the mask is all parallel or all serial
     - ``MIXED_GROUP`` (0x25)
   * - ``RUN``: no serial group without the serial collar; ``REPAIR_APPLY`` with merge
       needs rl_bira
     - ``NO_FEATURE`` (0x26)
   * - ``RUN``: the cost of every group in the mask (sum of the weights of its enabled
       lanes) is at most ``BUDGET``
     - ``OVER_BUDGET`` (0x24)
   * - A queue entry and a completion-status entry are free
     - ``QUEUE_FULL`` (0x27)

An accepted command gets the next 8-bit sequence number (0 after reset, wrapping) and
reserves one entry of the 9-entry completion-status FIFO. A command finds its entry free
when the accepted commands and the unread records hold fewer than five entries, not
counting the confirmation steps of the power-on sequence that have not yet posted (the
four entries beyond five are kept for them). It runs when every earlier
command has ended. When it ends, it posts exactly one completion record to that entry and
sets ``IRQ_STATUS[0]``. When the power-on sequence runs, its steps take the numbers 0 to 7
(0 to 2 without rl_bira), so the first command accepted after that core reset gets 8 (3
without rl_bira).

``RUN`` tests the enabled lanes of the groups in the mask. ``FUSE_LOAD`` reads and checks
the eFuse image. ``REPAIR_APPLY`` shifts repair words into every collar and verifies them.
``CLEAR_LOG`` empties the fail log, zeroes ``DROP_COUNT``, clears the overflow flag and both
holding registers. ``SOFT_RESET`` is described under Clocks and resets. Both wait in the
queue like any other command, so they never meet a running command, a repair, a fuse load or
a step of the power-on sequence.

Commands are accepted in the order in which their writes are performed. Of two ``CMD``
writes that reach the register space in one cycle, the APB write therefore takes the lower
sequence number, and the TAP write is checked against the state after it (for example
``QUEUE_FULL`` when the APB command took the last entry).

A write of 1 to ``ABORT`` stops the running command and flushes the queue. The stopped
command and every flushed command post ``ABORTED``, in sequence order. Reads already in
flight when a run is aborted are still compared and logged. An abort with nothing queued
or running does nothing. Abort is never queued and is not subject to the validation
checks. Like every write, the ``ABORT`` write needs ``pprot[0] = 1`` and all strobes.

An abort acts on the commands that are queued or running in the cycle in which it is
performed. An APB access is performed in the cycle before the one in which its ``pready`` is
high. A command ends in the cycle in which it posts its completion record. From the next
cycle ``STATUS[5]`` and ``IRQ_STATUS[0]`` read 1, and with ``IRQ_ENABLE[0]`` set, ``irq``
rises one cycle later still. A queued command leaves the queue in the cycle after the
command before it has posted its record, or in the cycle after its own ``CMD`` write is
performed when nothing is queued or running, and it starts in the following cycle.
``CLEAR_LOG`` and ``SOFT_RESET`` post their record in the cycle in which they leave the queue
and act (clear the log, or reset) in the next cycle. For an ``ABORT`` write performed in
cycle A, each command has this outcome:

.. list-table::
   :header-rows: 1

   * - Command in cycle A
     - Status
     - Results
   * - Has posted its record before cycle A
     - Its own
     - Its own
   * - Ends in cycle A
     - Its own. The commands queued behind it are flushed
     - Its own
   * - Running, and ends after cycle A
     - ``ABORTED``
     - Those it has reached when the stop takes effect (see below)
   * - Queued, or leaving the queue in cycle A
     - ``ABORTED``, posted without running
     - None

So a command whose record is posted in cycle P posts ``ABORTED`` when the ``pready`` of the
``ABORT`` write is high in cycle P or earlier, and its own status when that ``pready`` is
high in cycle P + 1 or later. Because ``irq`` rises in cycle P + 2, the last ``ABORT`` that
still gives ``ABORTED`` has its ``pready`` high two cycles before ``irq`` rises. A command
accepted after the abort is not flushed, even when the stopped command has not posted yet,
and it runs once that command has ended.

A stop can come after a command has done all its work, for example while the analysis of a
run finishes after its last group has ended, after a fuse load has checked its last word, or
after an apply has completed its merged image. The command then posts ``ABORTED`` with the
results of a completed command. Otherwise a stopped command leaves these results:

* ``RUN``: every read that reached an SRAM is compared and logged as in a complete run, and
  the verdicts follow the rule in Verdicts after a stop.
* ``FUSE_LOAD``: the image is discarded (see eFuse image and repair).
* ``REPAIR_APPLY``: the repairs active before the apply when the abort is performed before
  the activation cycle, otherwise the new words with no read-back result (see eFuse image
  and repair).

A run whose cycle count since it started reaches ``WATCHDOG`` is stopped in the same way
as an abort and posts ``TIMEOUT``, unless it posts its own record in that cycle. Unlike an
abort, a timeout does not flush the queue, and the commands behind the run still run.
``FUSE_LOAD`` waits at most 256 cycles for each acknowledge. ``REPAIR_APPLY`` takes a fixed
number of cycles set by the chain length.

The first stop of a run decides its status. When the watchdog and an abort or a TAP reset
stop a run in the same cycle, the run posts ``TIMEOUT``, and an abort still flushes the
queue.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ``OK``
     - Command completed
   * - 0x01
     - ``ABORTED``
     - Stopped or flushed by an abort or a TAP reset
   * - 0x02
     - ``TIMEOUT``
     - Run stopped by the watchdog
   * - 0x03
     - ``SKIPPED``
     - Confirmation step of the power-on sequence left out, because no memory had the
       verdict repairable unconfirmed when its round was decided
   * - 0x10
     - ``FUSE_CRC``
     - eFuse image CRC mismatch
   * - 0x11
     - ``FUSE_HEADER``
     - eFuse header has a wrong magic or version, or too many entries
   * - 0x12
     - ``FUSE_RANGE``
     - An eFuse entry names a memory, row or column out of range
   * - 0x13
     - ``FUSE_NO_ACK``
     - No eFuse acknowledge within 256 cycles
   * - 0x14
     - ``VERIFY_FAIL``
     - Repair words read back from the chain differ from those shifted in
   * - 0x15
     - ``NO_FUSE_IMAGE``
     - Fuse-only apply without a valid fuse image. Empty repair words are applied
   * - 0x20 to 0x27
     - Rejections
     - See the validation table
   * - 0x28
     - ``LOCKED``
     - Write to a locked register
   * - 0x29
     - ``BAD_ADDRESS``
     - Unmapped offset, RO write, unprivileged write or missing strobes

March programs
--------------

A program is a list of up to 32 elements. An element has an address order, an address
scheme, a background, a serial shift direction and one to eight operations. It applies
its operations, in order, at every address of every memory of the group, and it visits
every address of every memory exactly once, in the order below.

Microcode element format
~~~~~~~~~~~~~~~~~~~~~~~~

``UCODE_OPS[e]`` holds eight 4-bit operation codes. Operations run from code 0 up to the
first ``NONE``.

.. list-table::
   :header-rows: 1

   * - Code
     - Operation
   * - 0
     - ``NONE`` (end of the list)
   * - 1, 2
     - ``r0``, ``r1``: read and compare with the background (0) or its inverse (1)
   * - 3, 4
     - ``w0``, ``w1``: write the background or its inverse
   * - 5, 6
     - ``dr0``, ``dr1``: double read, two back-to-back reads of one address, both compared
   * - 7
     - ``pause``: wait ``PAUSE`` cycles
   * - 8 to 15
     - illegal

``UCODE_CTL[e]`` fields: order 0 up, 1 down, 2 either (runs up), 3 illegal; scheme 0
fast-column, 1 fast-row, 2 address complement, 3 illegal; background 0 solid,
1 checkerboard, 2 row stripe, 3 column stripe, 4 bit index, 5 to 7 illegal; background
select (used by bit index only, must be 0 otherwise); shift direction (serial groups only).

An element is legal when its first operation is not ``NONE``, no operation follows a
``NONE``, no code is 8 to 15, and its control word has no illegal field. Legality is
computed when either word is written.

Addresses
~~~~~~~~~

For a memory of depth D with column-mux factor M and R = D / M rows:

.. list-table::
   :header-rows: 1

   * - Scheme
     - Up order
   * - fast-column
     - 0, 1, 2, ..., D-1
   * - fast-row
     - for column 0 to M-1, for row 0 to R-1: address row x M + column
   * - address complement
     - 0, D-1, 1, D-2, 2, D-3, ... (alternately the lowest and the highest address not yet
       visited)

The down order of every scheme is the exact reverse of its up order.

The group's step count for an element is the largest depth among the enabled lanes of the
group. A memory of depth D takes part in the first D steps and is idle (no access, no
compare) in the rest. Its step k visits the k-th address of its own order.

Backgrounds
~~~~~~~~~~~

Data value 0 of a cell is its background value and 1 its inverse. With row parity the
least significant bit of the row address, and column parity the least significant bit of
the physical column (b x M + c), the background value of bit b is:

.. list-table::
   :header-rows: 1

   * - Background
     - Value
   * - solid
     - 0
   * - checkerboard
     - row parity XOR column parity
   * - row stripe
     - row parity
   * - column stripe
     - column parity
   * - bit index, select s
     - bit s of the bit index b

Note that with an even column-mux factor every bit of a word has the same column parity,
so the first four backgrounds give a word whose bits are all equal. The bit-index
background gives two bits of one word opposite values whenever their indices differ in
bit s, so eight selects separate every pair of bits of a 144-bit word.

Operations and timing
~~~~~~~~~~~~~~~~~~~~~

One operation is issued per cycle per running group. A read or write costs one cycle, a
double read two, and a pause ``PAUSE`` cycles. An element made of pause operations only
runs once, not once per address. A pause among other operations is taken at every step.
For a serial group, every step is repeated for every bit position from 0 to the largest
width of its enabled lanes minus 1, and a lane takes part only in positions below its own
width.

The model's cycle count of an element is its step count times the cycle cost of its
operation list (times the bit-position count for a serial group). A group's test time is
measured from its first memory access to its last, so a pause element at the start or
end of a program is not part of it. It equals the sum of its elements'
counts plus at most 2 cycles for each element boundary, when retest is off and nothing
fails. A failing read may hold the group while its records drain.

Built-in programs
~~~~~~~~~~~~~~~~~

All built-in elements use fast-column addressing. On serial groups, element e shifts left
when e is even and right when e is odd (see Fault location).

March C- (program 1), six elements with the solid background::

  E0 either(w0)  E1 up(r0,w1)  E2 up(r1,w0)  E3 down(r0,w1)  E4 down(r1,w0)  E5 either(r0)

DiagRSMarch with double reads (program 2) takes the March C- structure and places a double
read where each element first reads a cell, so that a deceptive read-destructive fault,
whose first read returns the right value and flips the cell, fails on the second read. It
follows the placement of double-read operations in "An Efficient Built-In Self-Diagnostic
Method for Non-Traditional Faults of Embedded Memory Arrays", chapter 5. The element list
below is this block's own. Elements E0 to E5 use the solid background. Elements E6 to E21
repeat a write and a double-read pass with the bit-index background for select 0 to 7::

  E0 either(w0)
  E1 up(dr0,w1,r1)     E2 up(dr1,w0,r0)
  E3 down(dr0,w1,r1)   E4 down(dr1,w0,r0)
  E5 either(dr0)
  E(6+2k) up(w0) bit index k      E(7+2k) up(dr0,w1,dr1) bit index k     k = 0..7

It detects stuck-at, transition, address-decoder and state coupling faults as March C-
does, single-cell incorrect-read, read-destructive and deceptive read-destructive faults,
intra-word and inter-word incorrect-read and read-destructive coupling faults, and read and
write disturb coupling faults whose aggressor and victim bits hold opposite values in some
element.

Serial groups
~~~~~~~~~~~~~

A serial collar is reached through one serial-in and one serial-out bit. A read reads the
whole word into the collar and returns one bit on serial-out. A write writes back the
collar's copy of the word shifted by one position. A left shift moves serial-in into bit 0,
and a right shift moves serial-in into bit W-1. Every step of a serial group is repeated for
every bit position p, and each position runs the whole operation list of the element. The
target position of p is bit W-1-p for a left shift and bit p for a right shift. The bit
shifted in at position p is the data value of the target position, so after W positions
the word holds the element's data in every bit.

A read returns the bit that holds the content of the target position at that moment:

.. list-table::
   :header-rows: 1

   * - Read
     - Left shift
     - Right shift
   * - In an element without a write
     - Bit W-1-p
     - Bit p
   * - Before the write of its position
     - Bit W-1
     - Bit 0
   * - After the write of its position
     - Bit 0
     - Bit W-1

The returned bit is compared with the expected value of the target position. The failing
bit that a record names is the located bit of Fault location below.

Every write shifts the word, so an element that runs on a serial group may hold at most one
``w0`` or ``w1``. A microcode run whose mask holds a serial group is rejected with
``BAD_PROGRAM`` when an element of the program breaks this rule. The built-in programs
follow it.

Fault location
^^^^^^^^^^^^^^

In this section W is the lane's own width, and every rule applies per lane. Each serial read
and each serial write is exactly one access of the memory array, and nothing else accesses
the array during a run. Every read, retest reads included, loads the collar's copy with the
word read. Every write writes the copy shifted by one position and then keeps the written
word as the copy, so a write that follows another write without a read in between shifts the
word written before (at the first position of a write-first element this is the last word
read or written at the previous address). Core reset and soft reset clear the copy to 0,
and otherwise it is kept from one run or command to the next.

A faulty cell corrupts every content that is read out of it and shifted on. In a left-shift
element that reads each position before writing it, the content of each bit moves through
the bits above it, so a faulty bit f can corrupt the contents of bits f to W-1. In a
right-shift element of that kind the contents move through the bits below, so it can
corrupt bits 0 to f. A later read pass in the opposite direction visits the target
positions starting from the side that the fault did not reach (after a left-shift element,
a right-shift pass targets bits 0, 1, 2, ... in turn). When every bit of the word holds the
same data value, its first failing position is the faulty bit. A read pass in the same
direction as the last write starts on the corrupted side, and its first failing position is
usually the shift end, not the fault.

Each serial read observes one cell of the word:

.. list-table::
   :header-rows: 1

   * - Read
     - Observed cell
     - Located bit
   * - In an element without a write
     - The target bit
     - The target position, by the pass rule below
   * - Before the write of its position
     - The exit bit (W-1 for a left shift, 0 for a right shift), holding the content of
       the target position
     - The target position, by the pass rule below
   * - After the write of its position
     - The entry bit (0 for a left shift, W-1 for a right shift), holding the bit just
       shifted in
     - The entry bit, always

A read after the write of its position sees only the bit that was shifted in, so a failure
of such a read is located at the entry bit, and its record names the entry bit whatever
the position. These records of one element and address share one key and merge.

The other reads are located by passes. A pass is one element at one address of one lane,
over every bit position below the lane's width. Each group keeps the shift direction and the
background of the last element of its run that held a write (``w0`` or ``w1``). The current
element does not count. A pass is a locating pass when all of these hold:

* an earlier element of the run held a write,
* the element shifts in the opposite direction to that last write element,
* the element's background and the last write element's background are both uniform on the
  lane. Solid and row stripe are uniform. Checkerboard and column stripe are uniform when
  the lane's column-mux factor is 2 or more, because every bit of a word then has the same
  column parity. Bit index is never uniform.

The pass rule is:

* In a locating pass, the first failing position (of the reads located by passes) is
  located, and its record names the target position. A later failing read at the same
  position, such as the second read of a double read, a later operation of the element or a
  retest, is located too. A failing read at any later position of the same pass is logged
  with the suspect flag, and its bit field holds the located bit of the pass.
* In a pass that is not a locating pass, every failing read located by passes is logged
  with the suspect flag and bit field 255.

Suspect records of one pass therefore share their key per operation and second-read flag,
and merge through the repeat count. Retest reads of a serial lane read the same observed
cell again, and a retest result takes the located bit and the suspect flag of the read it
repeats. Pause operations do not affect passes.

Located reads go to the redundancy analysis as events. Suspect reads are logged but send no
event. The pass/fail flag of a memory is set by every failing read, located or suspect.

A located read is exact when the cell that it observes holds a content written straight from
serial-in, which has passed through no other cell. Two kinds of read are exact:

* a read after the write of its position, which observes the entry bit,
* any other read at position 0 of a locating pass, both reads of a double read included,
  which observes the exit bit. That bit is the entry bit of the last write element, written
  from serial-in at that element's last position.

A retest read is exact when the read it repeats is. Every other located read takes its bit
from the pass rule, which the limits below can put on the wrong bit. Exact reads therefore
name bit 0 or bit W-1 only. The redundancy analysis takes a serial failure as evidence
against an active spare column only when its read is exact (see Defective spares on serial
memories).

The built-in programs alternate the shift direction on serial groups: element e shifts left
when e is even and right when e is odd. Every element of March C- and of DiagRSMarch E1 to E5
that reads before writing then follows a write element of the opposite direction with the
solid background, so each of its passes is a locating pass. The bit-index elements of
DiagRSMarch locate only through their reads after a write. A microcode program sets the
direction of each element itself.

The rule locates one faulty cell per word whose fault shows in its own content, such as a
stuck-at cell or a transition fault whose cell ends at the wrong value. It has these limits:

* Two faulty bits in one word. A locating pass names the one it reaches first. The other is
  suspect in that pass, or it never fails at all when the first one masks it (a stuck-at-0
  cell below a stuck-at-1 cell). It is located only by a locating pass of the other
  direction in which it fails first.
* A coupling fault between two bits of one word. The aggressor content moves during the
  pass, so the located bit can be the victim, the aggressor or a bit between them, and the
  analysis can spend a spare column on a good column.
* An intermittent cell that fails while a content shifts through it, but not at its own
  position, is located at a later bit of the pass, a good bit.
* A fault that corrupts a passing content while its own final content is right (for
  example a state coupling fault inside the word whose victim ends at its right value) is
  located at the first corrupted bit after it. A single transition fault is located at its
  own bit, because in a locating pass each cell of the word makes one transition at most.
* A deceptive read-destructive cell is read by every read of the word, not only at its own
  position, so inside the word its first read already fails and its records look like those
  of a stuck cell. The double-read signature remains only at the exit bit.
* A program that never reverses direction, or uses only non-uniform backgrounds, has no
  locating pass. Only its reads after a write are located (entry-bit faults), every other
  failing read is suspect, and the analysis sees no event for faults elsewhere in the word.
  Pass/fail is still exact.

Because a located read names only the first faulty cell that its pass reaches, a run cannot
show that the analysis has seen every faulty cell of a serial memory. A failing serial memory
whose located failures the analysis covers therefore reads repairable unconfirmed (6), not
repairable (see Redundancy analysis and verdicts). When a run that you started leaves a
memory with that verdict, you should apply the merged repair and run its group again. A
memory that passes that run reads pass (1). Only a confirmation run of the power-on sequence
gives a memory that passes the verdict repairable (see Power-on sequence).

Groups and power tokens
-----------------------

Each lane (memory) has a group (0 to 15), an enable and a token weight. A group's cost is
the sum of the weights of its enabled lanes. When a run starts, the groups of its mask are
pending. Whenever a slot is free, the lowest-numbered pending group whose cost fits in the
budget left is started in the lowest free slot (a group that does not fit is passed over
and later groups may start). A group ends when its last operation has been issued and the
records of its last failing read have been handed to the fail log. Its tokens are then
returned. The sum of the costs of the running groups never exceeds ``BUDGET``. A run ends
when every group of its mask has ended and the redundancy analysis has finished. Every
record of the run has then been merged, appended or dropped, so a read of the log,
``LOG_COUNT`` or ``DROP_COUNT`` after its completion record is posted sees the whole run.

Fail records
------------

A fail record is 64 bits. The stream sends it as one 64-bit word. The register window
shows bits 31:0 in ``LOG_LO`` and bits 63:32 in ``LOG_HI``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - memory
     - Memory number
   * - 19:6
     - address
     - Word address
   * - 27:20
     - bit
     - Failing bit of the word (for serial groups, the located bit of Fault location)
   * - 32:28
     - element
     - Element number
   * - 35:33
     - operation
     - Index of the operation in the element (0 to 7)
   * - 41:36
     - background
     - [38:36] background select, [41:39] background code
   * - 42
     - second
     - The failing read is the second read of a double read
   * - 43
     - direction
     - Shift direction, 1 = right (serial groups, 0 for parallel groups)
   * - 44
     - serial
     - The memory is tested through a serial collar
   * - 46:45
     - class
     - 0 no retest, 1 stable, 2 intermittent, 3 retest only
   * - 47
     - suspect
     - Serial groups: the read was not located (a later failing position of a locating
       pass, or any failing read of another pass), so the bit is only its target position
       and no event went to the redundancy analysis. 0 for parallel groups
   * - 55:48
     - repeat
     - Further failing observations merged into this record (0 to 255)
   * - 63:56
     - reserved
     - 0

Every failing bit of every failing read becomes one record (one observation), or, with
retest, one record per failing bit whose repeat count holds its failing retests. The key
of a record is every field except the repeat count. When a record arrives whose key equals
that of a record still in the log, the stored record's repeat count grows by the new
record's observation count (1 plus its repeat count) instead of adding an entry. Therefore
the log, read as a multiset in which each record counts 1 plus its repeat count, does not
depend on when or how fast it is read.

A record that finds the log full and matches no entry is dropped. The log still counts as
full in the cycle in which its head leaves, so a record that meets that cycle and matches no
entry is dropped too. Observations beyond a repeat count of 255 are dropped. Every dropped
observation is added to ``DROP_COUNT`` and sets the sticky overflow flag (``STATUS[7]``,
``IRQ_STATUS[2]``). So the failing observations handed to the log always equal the sum over
logged records of 1 plus the repeat count plus ``DROP_COUNT``.

With the drop policy, records are dropped at once when the log is full. With the hold
policy, the running groups stop issuing while the log is full, for up to ``HOLD_TIMEOUT``
cycles, and then records are dropped until space appears.

Records of one failing read are logged in ascending bit order. The order of records of
different reads and different memories is free. The pass/fail flag of a memory is set by
its comparator and never depends on the log.

Reading the log
~~~~~~~~~~~~~~~

With ``CTRL[0]`` set, the log drains to the stream: the head is presented on ``rec_data``
with ``rec_valid`` and leaves when ``rec_ready`` is high in the same cycle. ``rec_data``
stays stable while ``rec_valid`` is high and ``rec_ready`` is low. Pops through the
register window do nothing then.

The stream has one output register. The record waiting on ``rec_data`` has already left
the log: ``LOG_COUNT`` does not count it, a new record of its key starts a new entry, and it
is still offered after ``CTRL[0]`` is cleared. With ``rec_ready`` held low, the log and the
stream together therefore keep ``FIFO_DEPTH`` + 1 records before records are dropped.
``CLEAR_LOG`` and a soft reset discard the record waiting on ``rec_data``, and
``rec_valid`` then falls without a transfer.

With ``CTRL[0]`` clear, ``rec_valid`` stays low and each source pops through its own
holding register. A write to ``LOG_POP`` moves the head into the holding register of the
source that wrote (APB or TAP) and sets its ``LOG_VALID``, or clears ``LOG_VALID`` when the
log is empty. The holding register can be read again and again until the same source pops
again. A record popped by the TAP stays in the TAP holding register across a TAP reset.
When APB and TAP pop in the same cycle, APB gets the head and the TAP gets the next record.
A pop in the same cycle as a repeat-count increment of the head returns the incremented
count.
A pop performed in the cycle in which ``CLEAR_LOG`` takes effect is cleared with the log,
so its ``LOG_VALID`` reads 0 afterwards. A pop in the cycle of a soft reset still moves the
head into its holding register.

Retest
------

With a retest count N of 1 to 7, a group issues no operation after a read until the read's
result is known (the second read of a double read still follows the first at once). When a
read fails in some lanes, N retest reads of the same address with the same expected data go
to those lanes only. Retest reads are not element visits. Each failing bit is then
classified stable (failed the read and every retest), intermittent (failed the read and
passed a retest) or retest only (passed the read, failed a retest, in a lane that failed
the read in another bit). For a double read, the retests of the first read follow the
second read, and the retests of the second read follow those. Each failing bit's record
carries the class and is written once. The record
stands for the bit's failing observations (the read, if it failed, and every failing
retest), so its repeat count is that number minus 1. For stable and intermittent bits
this is the number of failing retests. Retest costs the compare latency per read, so test
time is measured with retest off.

A failing read may hold its group while its records wait for the fail log (see Operations
and timing). With retest on, such a hold stops the group before its next operation but
never delays a retest read or the second read of a double read. The hold policy of a full
log (see Fail records) still stops every operation.

When an abort or the watchdog stops a run, the retests not yet issued are dropped. A failing
read that is still waiting for retests is logged once its group is quiet, classified by
the rules above over the retests it has received. A bit whose read failed is therefore
stable when every received retest failed, also when none was received.

Redundancy analysis and verdicts
--------------------------------

Each memory has two spare rows and two spare columns. A spare column replaces one physical
column. The analysis sees every failing read except the suspect reads of serial groups
(see Serial groups). It starts each run from the spares already active in the collars,
allocates spares online for must-repair lines (a row with more failing columns than spare
columns left, or a column with more failing rows than spare rows left), keeps up to eight
further failing cells per memory, and allocates the remaining spares when the memory's
group ends by trying every assignment. When several assignments cover the stored cells
(for example a spare row or a spare column for a single cell), which one is taken is free.
A failure on a line served by an active spare marks that spare defective, and the line is
moved to another free spare of the same kind or the memory is unrepairable. On a serial
memory a spare column is marked only on exact evidence (see Defective spares on serial
memories). When the failing cell lies on both an active spare row and an active spare
column, the spare row is taken as defective. A read with three or more failing bits takes a
spare row and never marks an active spare column defective. More than eight uncovered
failing cells make the memory unrepairable.

The must-repair rule counts only failing cells that no allocated spare covers, and it is
applied to each failing read before that read's cells are counted against the eight-cell
store. With r spare rows and c spare columns left, the cells that can stay uncovered are
then at most 2rc, which is 8 with two of each, so the store limit never makes a memory
unrepairable that the spares could still repair.

Defective spares
~~~~~~~~~~~~~~~~

Every spare has a defective flag, which you read per memory in ``SPARE_DEFECT``. A flag is
set when the analysis marks its spare defective and when a fuse image that carries the flag
is loaded. Only a core reset clears the flags. Soft reset, ``FUSE_LOAD``,
``REPAIR_APPLY`` and later runs keep them. A spare marked defective in a run is flagged by
the time the run ends, also when the run is later aborted or stopped by the watchdog.

The analysis never allocates a flagged spare. At the start of a run it takes the flags of
every memory of the run as they stand:

* A flagged spare that is not active in the collar is neither free nor used. It stays off.
* A flagged spare that is active in the collar is defective from the start of the run,
  whether or not its line fails in this run. Its line is moved to the lowest-numbered free
  spare of the same kind that is not flagged, as for an active spare that fails, and the
  memory is unrepairable when there is none. The line is left alone when another active
  spare of the same kind that is not flagged already serves it. Failures read through the
  defective spare are covered by the moved line and are not counted again.
* The exhaustive search at the end of the group uses only free spares that are not
  flagged. A memory whose spares of one kind are all flagged is repaired with spares of the
  other kind alone, so every row with more failing cells than the free spare columns, or
  a read with three or more failing bits, makes it unrepairable. With all four spares
  flagged, any failure that is not covered makes it unrepairable.

The allocation that the analysis publishes never enables a flagged spare.

Defective spares on serial memories
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The row of a serial failure is always right, because every content that a serial read
observes has passed only through the cells of the word at its own address. A failure on an
active spare row of a serial memory therefore marks that spare defective as on a parallel
memory.

The bit of a serial failure is right for certain only when its read is exact (see Fault
location). An exact failure on an active spare column marks that spare defective as on a
parallel memory. Any other failure on an active spare column that no active spare row
covers may come from a defective spare or from a fault that the pass rule located at the
wrong bit, and the block cannot tell which. Such a failure marks no spare and allocates
nothing. It counts as covered by that spare column, which stays in the allocation. It
therefore never sets a defective flag, in ``SPARE_DEFECT`` or in a merged image.

Because exact reads name only bit 0 and bit W-1, a run can flag a spare column of a serial
memory only when it replaces a physical column of one of those two bits. A defective spare
column on any other bit leaves the memory repairable unconfirmed, with its failures in the
log, and is not flagged. It stays in the allocation, so every later run and power-on reads the
memory repairable unconfirmed.

A flag that a fuse image carries is taken as it stands, because the image does not record
the evidence that set it. An image written back by a block that flagged serial spare columns
on any failure can therefore carry flags on good spares, and every load of it sets them again.

.. list-table::
   :header-rows: 1

   * - Code
     - Verdict
     - Meaning
   * - 0
     - not tested
     - The memory has not been in a run since reset or soft reset
   * - 1
     - pass
     - No compare failed
   * - 2
     - repairable
     - Failures found on a parallel memory, and the allocation covers them all. In a
       confirmation run of the power-on sequence, also a memory that passes after the
       verdict repairable or repairable unconfirmed, which is the only way a serial memory
       gets this verdict
   * - 3
     - unrepairable
     - Failures found that the spares cannot cover
   * - 4
     - incomplete
     - An abort or the watchdog stopped the run before the memory had made all its reads
       (see Verdicts after a stop)
   * - 5
     - fail
     - Failures found, and rl_bira is not built
   * - 6
     - repairable unconfirmed
     - Serial memories only. Failures found, and the allocation covers every located
       failure, but the run cannot show that the memory has no other faulty cell (see
       Fault location). The power-on sequence runs such memories again (see Power-on
       sequence)

The verdict of a memory is replaced by each run that includes it. Until the memory fails in
the run, its verdict reads what a pass would give it: pass, or in a confirmation run of the
power-on sequence the verdict of a memory that passes (see Confirmation rounds), which can
be repairable. While the analysis of a failing memory is still running, its verdict reads
fail (5), and it changes to repairable, repairable unconfirmed or unrepairable before the
run ends. A verdict is therefore final only once the run's completion record is posted.

Verdicts after a stop
~~~~~~~~~~~~~~~~~~~~~

When an abort or the watchdog stops a run, each memory of the run is judged by the reads
that reached it at its SRAM port. A memory that has made every read that the complete run
would make on it, retest reads included, gets the verdict that the complete run would give
it, and its analysis finishes as in a complete run. This holds whether or not its group
had ended, so it also holds for a memory whose last read was made while deeper memories of
its group, retests of other memories or a pause still ran. Every other memory reads
incomplete (4), and its analysis does not finish. A memory whose group never started has
made no read.

A program without reads makes no read on any memory, so after a stop every memory of the
run reads pass. The analysis of a memory whose group never started does not finish in that
case either.

eFuse image and repair
----------------------

The eFuse port reads one 32-bit word per request. ``fuse_req`` and ``fuse_addr`` stay
stable until ``fuse_ack`` is high, and the data is taken in that cycle. An image has a
header, n entries of E words each and a CRC word. Version 1 has two words per entry (E =
2) and no defective flags. Version 2 adds a third word with the defective flags (E = 3).
The loader takes both versions.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - Header: [31:16] magic 0xF05E, [15:8] version (1 or 2), [7:0] entry count n (0 to
       NUM_MEM)
   * - 1 + E x j
     - Entry j, word A: [13:0] spare row 0, [14] its enable, [28:15] spare row 1, [29] its
       enable, [31:30] reserved 0
   * - 2 + E x j
     - Entry j, word B: [11:0] spare column 0, [12] its enable, [24:13] spare column 1,
       [25] its enable, [31:26] memory number
   * - 3 + 3j
     - Version 2 only. Entry j, word C: defective flags, [0] spare row 0, [1] spare row 1,
       [2] spare column 0, [3] spare column 1, [31:4] reserved 0
   * - 1 + E x n
     - CRC-32 of words 0 to E x n
   * - ...
     - Words past the CRC are not read

The CRC is the common CRC-32 (polynomial 0x04C11DB7, reflected, initial value and final XOR
0xFFFFFFFF) over the bytes of the words, each word least significant byte first. The load
fails with ``FUSE_HEADER`` (wrong magic, a version other than 1 or 2, or more than NUM_MEM
entries), ``FUSE_RANGE`` (a memory number at or past NUM_MEM, an enabled row at or past the
memory's row count, an enabled column at or past width x M, or a spare that its entry both
enables and flags defective), ``FUSE_CRC`` or ``FUSE_NO_ACK``. After any failure no repair
or flag from that image is used (``FUSE_STATUS[0]`` is 0). A wrong header or a missing
acknowledge ends the load at once. Otherwise the whole image is read, and a CRC error is
reported ahead of a range error. A later entry for the same memory replaces an earlier one
(flags included), and the addresses of disabled spares are taken as 0. Reserved bits are
ignored. When the load succeeds, the defective flags of the image are added to the flags
already set, which are never cleared by a load. A version 1 image adds no flags.

The eFuse array must give ``fuse_ack`` as a one-cycle pulse while ``fuse_req`` is high.
``fuse_req`` is low for one cycle after each acknowledge, and an acknowledge that is still
high when the next request starts is taken for that request. A load stopped by an abort or
by a missing acknowledge withdraws ``fuse_req`` without an acknowledge, and the eFuse array
must then drop that request. After an abort, ``fuse_req`` is low from the cycle after the
one in which the abort is performed.

A load checks its last word (the CRC word, when the header is good) two cycles before it
posts its record, and a good image and its defective flags are taken at the end of that
cycle. A load that an abort stops before that check discards its image and adds no flags,
so ``FUSE_STATUS[0]`` reads 0 afterwards, also when an earlier load had succeeded. A load
stopped after the check keeps its image and its flags and posts ``ABORTED``. For a load that
would post its record in cycle P, an abort performed in cycle P - 2 or P - 1 therefore
leaves ``FUSE_STATUS[0]`` at 1 for a good image, and one performed earlier leaves it at 0.

The repair word of a memory (shown in ``REPAIR_LO`` and ``REPAIR_HI``) is: [13:0] row 0,
[14] row 0 enable, [28:15] row 1, [29] row 1 enable, [41:30] column 0, [42] column 0 enable,
[54:43] column 1, [55] column 1 enable.

``REPAIR_APPLY`` with merge clear applies the fuse image (or nothing for memories it does
not name). With merge set it applies, for every memory whose analysis finished in the last
run that included it (and since the last reset or soft reset), the analysis allocation
(which includes the good spares that were active), and for every other memory its active
spares together with its fuse-image spares. There the active spares that are not flagged
keep their lines, and each fuse line that no spare already carries takes the lowest-numbered
spare of its kind that is neither in use nor flagged (the line of fuse spare 0 first). A
fuse line that finds no such spare is dropped.

No apply enables a flagged spare. The word of each memory is settled against its flags as
they stand when the apply starts. Every spare that is not flagged keeps its line. A line
that the word puts on a flagged spare (from the fuse image, from the active spares, or from
an allocation made before the flag was set) is moved to the lowest-numbered spare of the
same kind that the word leaves unused and that is not flagged, unless a spare of that kind
already carries the line. When no such spare is left, the line is dropped, and the next
run finds its failures. In a merge of active and fuse spares, the lines of flagged active
spares are placed before the fuse lines. Without flags, every word except a merge of active
and fuse spares is applied unchanged.

The words are shifted through the chain of all collars, activated together, then shifted
out again while being shifted back in and compared. An apply posts its record at most
2 x NUM_MEM x 56 + NUM_MEM + 10 cycles after it starts. A difference ends the command with
``VERIFY_FAIL``.

The active repairs change in one cycle. For an apply that starts in cycle S, the new words
are activated at the end of the activation cycle U = S + 56 x NUM_MEM + 2. The spare outputs
show them from cycle U + 1, and a read of ``REPAIR_LO`` or ``REPAIR_HI`` returns them when it
is performed in cycle U + 2 or later. Until then the old words are shown. Functional accesses
are not stopped by an apply. ``IMAGE_LEN`` reads 0 from cycle U + 1 until the new merged
image is complete, at the end of cycle P - 2 for an apply that posts its record in cycle P.
``IMAGE_DATA`` follows ``IMAGE_LEN`` one cycle later.

An aborted apply posts ``ABORTED``, also when its read-back found a difference. With P the
cycle in which it would post its record without the abort, it leaves these results:

.. list-table::
   :header-rows: 1

   * - Abort performed in cycle
     - Active repairs
     - Merged image
   * - S to U - 1
     - The old words
     - The old image
   * - U to P - 3
     - The new words
     - None, ``IMAGE_LEN`` reads 0
   * - P - 2 or P - 1
     - The new words
     - The new image

After the apply, the merged image can be read through ``IMAGE_INDEX`` and ``IMAGE_DATA``.
It is a version 2 image with a fresh CRC and one entry, in memory order, for every memory
with an enabled spare or a set defective flag. Its flags are those set at the end of the
apply, so a flag set by a later run appears only in the image of a later apply. Written
back to the eFuse array, it gives the next power-on the repairs and the flags of this
apply.

Power-on sequence
-----------------

When ``autostart`` is high as the core leaves reset, the block runs the steps below, in
this order, as if they were commands queued from a source of its own. Each step posts one
completion record with source 2 and the sequence number of the table, whatever its status,
and the next step runs anyway. When the last step has posted, ``done`` goes high and stays
high until the next core reset, and ``mem_verdict`` holds the verdicts. ``STATUS[9]`` is
set from the start of the sequence until its last record is posted.

.. list-table::
   :header-rows: 1

   * - Sequence number
     - Opcode
     - Step
   * - 0
     - ``FUSE_LOAD``
     - Load the fuse image
   * - 1
     - ``REPAIR_APPLY``, merge clear
     - Apply the fuse image
   * - 2
     - ``RUN``
     - Every group that has an enabled lane, with DiagRSMarch, no retest and the hold policy
   * - 3
     - ``REPAIR_APPLY``, merge set
     - Apply the fuse image merged with the analysis
   * - 4, 6
     - ``RUN``
     - Confirmation run of round 1 or 2, with the arguments of step 2
   * - 5, 7
     - ``REPAIR_APPLY``, merge set
     - Merged apply of round 1 or 2

Without rl_bira the sequence is steps 0 to 2, and there is no confirmation round. If the
lane registers make the run of step 2 malformed (for example a group over the reset
budget), step 2 runs nothing and posts that rejection code as its status.

Confirmation rounds
~~~~~~~~~~~~~~~~~~~

The sequence confirms the repairs of memories with the verdict repairable unconfirmed (6)
itself, in at most two rounds (``POWER_ON_ROUNDS``). A round is decided when the step before
it has posted its record:

* When some memory has verdict 6 at that moment, the run of the round tests every group
  that holds an enabled lane whose memory has verdict 6, and no other group. The apply of
  the round then merges the new analysis, whatever the status of the run.
* When no memory has verdict 6, both steps of the round are left out. Neither runs, and
  each posts ``SKIPPED``. A round after a left-out round is left out too.

A confirmation run replaces the verdicts of the memories of its groups as any run does. Its
analysis starts from the spares now active in the collars, as in any later run, so a failure
on an active spare is handled by the rules of Defective spares, those of Defective spares on
serial memories included. The one difference is the verdict of a memory that passes. It
reads repairable (2) when its verdict before the run was repairable or repairable
unconfirmed, unrepairable (3) when it was unrepairable, because the cells that made it
unrepairable need not fail again, and pass (1) when it was pass.

Note that the rounds act on the analysis as it is. When the serial rule locates a fault at
a good bit (see Fault location) and the analysis puts a spare column on that bit, the fault
fails again in the round that follows, on the line of that spare. Its reads are not exact,
so the spare is not flagged and stays in the allocation, and the memory reads repairable
unconfirmed (6) again. Such a memory is run in both rounds and still reads repairable
unconfirmed at ``done``, with no defective flag in the merged image. A stuck-at-0 cell below
a stuck-at-1 cell of its word fails only once a spare column replaces the stuck-at-1 cell,
so a round can find failures that the run before it did not show. A memory whose hidden
cells need more rounds than are left reads repairable unconfirmed or unrepairable at
``done``. When several covers fit the located cells (see Redundancy analysis and verdicts),
the cover taken decides whether round 1 already passes, so the number of rounds that run,
their records and the spares at ``done`` can differ for the same faults.

At ``done``, the first of these rules that matches gives the verdict of a memory:

.. list-table::
   :header-rows: 1

   * - Memory
     - Verdict at ``done``
   * - Lane disabled, or step 2 rejected or flushed by an abort before it started
     - Not tested (0)
   * - An abort or the watchdog stopped the last run of the sequence that started and
       included its group before the memory had made all its reads (see Verdicts after a
       stop)
     - Incomplete (4)
   * - Any other
     - The verdict of the last run of the sequence that ran its group (step 2, round 1 or
       round 2), with the rule above for a memory that passes a confirmation run

A memory that still reads repairable unconfirmed (6) at ``done`` has the allocation of its
last run applied by the apply that followed that run, unless that apply was aborted (see
eFuse image and repair). That allocation has not been confirmed (see Fault location for the
run that you start to confirm it).

Queue and completion-status entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The steps hold queue entries and completion-status entries as accepted commands do.
With rl_bira, steps 0 to 3 fill the 4-entry queue when the sequence starts. The
confirmation steps take no queue entry, because they are decided late. Once step 3 has
posted, the executor runs or leaves out steps 4 to 7 itself, ahead of any command in the
queue. Their completion-status entries are kept from the start: the completion-status FIFO
has nine entries, and a command is accepted only when the accepted commands and the unread
records hold fewer than five of them, not counting the confirmation steps that have not
yet posted (see Commands). So during the sequence one further command can be accepted, as
soon as step 0 has left the queue. Once the confirmation steps have posted, their records
count like any other, so after ``done`` a command is accepted only when fewer than five
records are unread. Without rl_bira, steps 0 to 2 leave one queue entry free, so two
commands can be accepted while their records are unread.

The confirmation steps count as queued from the start of the sequence until each has
posted. ``busy`` therefore stays high from the start of the sequence to the record of its
last step, and an ``ABORT`` at any time before that flushes the confirmation steps left.
``STATUS[3:1]`` counts only the steps and commands in the 4-entry queue, and ``STATUS[0]``
is set while a step or command runs or a confirmation step is decided.

A command accepted during the sequence, over APB or the TAP, gets sequence number 8 (3
without rl_bira) or a later one. It waits in the queue and runs after step 7 has posted,
also when the rounds are left out, so it never meets a step. A ``SOFT_RESET`` or
``CLEAR_LOG`` written during the sequence therefore acts only after ``done`` has risen.

Events during the sequence
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - ``ABORT``
     - The running step posts ``ABORTED``. A run stops as any aborted run does, and an
       apply keeps the words that it has activated (see eFuse image and repair). Every
       step left, confirmation steps included, then posts ``ABORTED`` in sequence order,
       whether or not its round would have run, followed by the queued commands. ``done``
       rises with the record of step 7 (step 2 without rl_bira). A command accepted after
       the abort is not flushed
   * - Watchdog during a run step
     - The run posts ``TIMEOUT``, and the next step runs. ``WATCHDOG`` keeps its reset
       value during the sequence, because it is locked
   * - Command write over APB or the TAP
     - Accepted and run after the sequence as described above, or rejected with
       ``QUEUE_FULL`` when no entry is free
   * - Write to a locked register, microcode included
     - ``LOCKED``, and the register is unchanged. The lock holds until the last step and
       every queued command have ended
   * - TAP reset
     - No effect on the steps. A TAP command queued behind them posts ``ABORTED`` when its
       turn comes, after step 7
   * - Core reset
     - The sequence ends without posting a record, ``done`` falls, and the active repairs
       and defective flags are cleared. When ``autostart`` is high as the reset ends, the
       sequence starts again at step 0

A soft reset cannot meet a step, because ``SOFT_RESET`` is a command and waits in the
queue. The sequence does not restart after it (see Clocks and resets).

Bound
~~~~~

The sequence runs at most one fuse load, three runs and four applies, and it ends at most
this many cycles after the core leaves reset:

* the fuse load, which waits at most 256 cycles for each of at most 3 x NUM_MEM + 2 image
  words,
* four applies, each at most 2 x NUM_MEM x 56 + NUM_MEM + 10 cycles,
* three runs. Each is stopped by the watchdog at the latest, ``WATCHDOG`` cycles after it
  starts (2^32 - 1 at the reset value), and then ends as any stopped run does, once its
  reads in flight are logged, or dropped after ``HOLD_TIMEOUT`` cycles of holding, and its
  analysis has finished,
* 2 cycles from the record of each step to the start of the next, and 1 cycle for each
  left-out step.

A run of the sequence that is not stopped takes its test time plus the time its records
hold the groups on a full log. The confirmation runs test only groups of serial memories.

TAP
---

The TAP follows IEEE 1149.1 with a 4-bit instruction register.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Code
     - Data register
   * - ``IDCODE``
     - 0001
     - 32-bit identification, 0x1524C001. Selected after TAP reset
   * - ``REGACC``
     - 1000
     - 46-bit register access
   * - ``BYPASS``
     - 1111
     - 1-bit bypass. Every other code selects BYPASS too

``REGACC`` is shifted least significant bit first. Bits shifted in: [31:0] write data,
[43:32] register offset (bits 33:32 ignored), [44] write, [45] go. At Update-DR with go set,
one register access is sent to the core. Bits captured at Capture-DR: [31:0] read data of
the last completed access (0 for a write or a rejected access), [32] an access has completed
since the last capture, [33] that access was rejected (as ``pslverr``), [34] the core is
out of reset, [35] an access is still pending, [36] an update was discarded because an
access was pending (sticky until the next capture).

The core never waits for TCK. The TAP's request is carried by a request and acknowledge
handshake whose payload stays stable while the request is pending. An access reaching the
register space in the same cycle as an APB access is performed after it. APB traffic
delays a TAP access by at most one APB access, because the register file is free for the
TAP in the setup phase of the next APB transfer. TAP accesses have the privilege of
``pprot[0] = 1`` and all strobes.

An Update-DR sends an access only when at least 46 bits have been shifted since the last
Capture-DR. Five TMS ones from Shift-DR or Pause-DR pass through Update-DR on their way to
Test-Logic-Reset, as IEEE 1149.1 prescribes, so a reset before 46 bits have been shifted
sends no access, whatever bit 45 holds. A shift longer than 46 bits keeps the last 46 bits
shifted in. A TAP command that has ended by the time the core sees the TAP reset keeps its
own status.

Concurrent requests
-------------------

The table lists every place where two requests can meet on one register or resource, with
its outcome and the section that defines it. The last column names the top-level test that
exercises the case, where there is one.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
     - Defined in
     - Test
   * - APB and TAP access in one cycle
     - APB first, TAP after it
     - TAP
     - ``log_pop_same_cycle``, ``meet_register_write``
   * - APB access every cycle and a TAP access
     - TAP delayed by at most one APB access
     - TAP
     - ``tap_regacc``
   * - APB and TAP write ``CMD`` in one cycle
     - APB command takes the lower sequence number, TAP command checked after it
     - Commands
     - ``meet_command_queue``
   * - A lane, program or budget write and a command in the next access
     - The command is checked against the new values
     - Register map
     - ``cmd_malformed``
   * - Write to a locked register (microcode included) during a command or the power-on
       sequence
     - ``LOCKED``, register unchanged
     - Register map
     - ``register_lock``
   * - ``ERROR`` cleared and a new error
     - Applied in the order of their accesses
     - Register map
     - ``error_register``, ``meet_error_clear``
   * - ``IRQ_STATUS`` bit cleared in the cycle its event sets it
     - The bit stays set
     - Register map
     - ``meet_error_clear``, ``meet_completion_clear``
   * - ``ERROR`` count, ``DROP_COUNT``, repeat count at their limits
     - Saturate. Observations past a repeat count of 255 are dropped and counted
     - Register map, Fail records
     - ``error_register``, ``log_repeat_saturate``
   * - ``CSTAT_POP`` from both ports, or with the FIFO empty
     - Each pop removes the head of its own cycle. An empty pop does nothing
     - Register map
     - ``meet_command_queue``
   * - A command write while the queue or the completion-status FIFO is full
     - ``QUEUE_FULL``
     - Commands
     - ``completion_fifo_full``, ``meet_command_queue``
   * - A command write during the power-on sequence, confirmation steps included
     - The steps hold queue and completion-status entries like commands. An accepted
       command takes a number after the last step and runs after it
     - Power-on sequence
     - ``meet_power_on_command``
   * - A command queued during the power-on sequence and the confirmation steps decided
       after it
     - The confirmation steps run or are left out first, in sequence order
     - Power-on sequence
     - ``poweron_command_confirm``, ``poweron_smoke``
   * - ``SOFT_RESET`` or ``CLEAR_LOG`` written while a command runs
     - Queued, runs after the commands ahead of it
     - Commands
     - ``meet_clear_queued``
   * - ``ABORT`` with nothing queued or running
     - Nothing happens
     - Commands
     - ``abort_run``
   * - ``ABORT`` against a running command with commands queued
     - All post ``ABORTED`` in sequence order
     - Commands
     - ``abort_run``, ``completion_fifo_full``
   * - ``ABORT`` performed in the cycle a command posts its record, or later
     - The command posts its own status, and the queue is flushed
     - Commands
     - ``abort_race``, ``meet_abort_end``
   * - ``ABORT`` performed before the cycle a command posts its record, too late to stop
       its work
     - ``ABORTED``, with the results of a completed command
     - Commands
     - ``abort_race``
   * - ``ABORT`` performed in the cycle a queued command leaves the queue
     - The command posts ``ABORTED`` without running
     - Commands
     - ``meet_abort_end``
   * - ``ABORT`` or the watchdog after a memory has made all its reads, before its group
       ends
     - The memory gets the verdict of the complete run
     - Redundancy analysis and verdicts
     - ``lane_stop_retest``, ``abort_race``
   * - A command accepted after an ``ABORT`` before the stopped command has posted
     - Not flushed, runs next
     - Commands
     - ``meet_abort_command``
   * - ``ABORT`` or TAP reset and the watchdog in one cycle
     - ``TIMEOUT``, and an abort still flushes the queue
     - Commands
     - ``meet_watchdog_abort``
   * - Watchdog with commands queued behind the run
     - ``TIMEOUT``, the queued commands run
     - Commands
     - ``watchdog_timeout``, ``meet_watchdog_end``
   * - ``ABORT`` during ``FUSE_LOAD``
     - ``ABORTED``, ``fuse_req`` withdrawn. The image is discarded unless the abort is
       performed in one of the two cycles before the record
     - eFuse image and repair
     - ``repair_abort``, ``abort_apply_sweep``
   * - ``ABORT`` during ``REPAIR_APPLY``
     - ``ABORTED``. Before the activation cycle nothing changes. From it on the new words
       stay active, and ``IMAGE_LEN`` reads 0 unless the abort is performed in one of the
       two cycles before the record
     - eFuse image and repair
     - ``repair_abort``, ``meet_abort_chain``, ``abort_apply_sweep``
   * - ``ABORT`` during the power-on sequence, a confirmation step included
     - The running step and the steps left, confirmation steps included, post
       ``ABORTED``
     - Power-on sequence
     - ``meet_abort_power_on``, ``poweron_abort_confirm``, ``poweron_abort_early``
   * - ``ABORT`` in the cycle a confirmation step is decided
     - The step posts ``ABORTED`` and does not run, as a queued command popped in that
       cycle
     - Power-on sequence
     - ``poweron_abort_decide``
   * - ``ABORT`` while the groups hold on a full log
     - The run ends once its reads in flight are logged, or dropped after ``HOLD_TIMEOUT``
     - Commands, Fail records
     - ``meet_abort_hold``
   * - ``IMAGE_LEN``, ``IMAGE_DATA`` or ``REPAIR_LO`` read during an apply
     - Old values up to the activation cycle, then the new words and an image of 0 until
       the image is complete (``REPAIR_LO`` and ``IMAGE_DATA`` one cycle later)
     - Register map, eFuse image and repair
     -
   * - Functional access while the memory's group runs
     - Ignored
     - Ports
     -
   * - Soft reset against configuration, repairs, flags and completion records
     - Kept
     - Clocks and resets
     - ``soft_reset``, ``defect_soft_reset``
   * - Soft reset after the power-on sequence
     - ``mem_verdict`` returns to not tested, ``done`` stays high
     - Clocks and resets
     - ``meet_power_on_command``
   * - ``CLEAR_LOG`` or soft reset with a record waiting on the stream
     - The record is discarded, ``rec_valid`` falls without a transfer
     - Reading the log
     - ``soft_reset``
   * - ``LOG_POP`` in the cycle ``CLEAR_LOG`` or a soft reset takes effect
     - Cleared with the log, or kept in the holding register after a soft reset
     - Reading the log
     -
   * - ``LOG_POP`` with the stream enabled, or with the log empty
     - Nothing, or ``LOG_VALID`` cleared with ``LOG_LO`` and ``LOG_HI`` kept
     - Reading the log
     - ``log_holding_registers``, ``meet_stream_pops``, ``meet_stream_switch``
   * - ``CTRL[0]`` cleared while a record waits on the stream
     - The record is still offered until taken, and pops take the next head
     - Reading the log
     - ``meet_stream_switch``
   * - The completion record of a run and the last records of the run
     - The records are in the log, or dropped, before the completion record is posted
     - Groups and power tokens
     - ``march_faults``
   * - APB and TAP pop the log in one cycle
     - APB gets the head, TAP the next record
     - Reading the log
     - ``log_pop_same_cycle``
   * - A record merges into the head as it is popped or streamed
     - The popped record carries the incremented count
     - Reading the log
     - ``log_merge_pop_race``
   * - A record's key matches an entry that leaves the log before the merge lands
     - The record is appended as a new entry
     - Fail records
     - ``log_merge_pop_race``
   * - Two records of one key back to back
     - The second merges into the first
     - Fail records
     - ``ora_log`` (unit)
   * - A record that matches no entry meets the cycle the head of a full log leaves
     - Dropped and counted
     - Fail records
     -
   * - Fail events of two memories in one cycle
     - Both are kept, the order in the log is free
     - Fail records
     -
   * - The verdict of a failing memory read while its analysis runs
     - Fail (5) until the analysis ends
     - Redundancy analysis and verdicts
     -
   * - A spare flagged by a run before an apply
     - The apply settles each word against the flags as they stand when it starts
     - eFuse image and repair
     - ``defect_rerun``
   * - Two groups that fit the budget only one at a time
     - The lower group number starts first
     - Groups and power tokens
     - ``admit_budget_eight``
   * - TAP reset during a TAP access handshake
     - The access completes once or not at all
     - Clocks and resets
     - ``tap_reset_handshake``, ``meet_tap_reset_access``
   * - TAP reset with a TAP command queued or running
     - It posts ``ABORTED``, APB commands and the power-on sequence (confirmation steps
       included) go on
     - Clocks and resets
     - ``tap_reset_run``, ``meet_abort_tap_reset``
   * - TAP reset after a TAP ``LOG_POP``
     - The record stays in the TAP holding register
     - Reading the log
     - ``log_holding_registers``
   * - Five TMS ones during a ``REGACC`` shift
     - No access is sent, because fewer than 46 bits were shifted
     - TAP
     - ``tap_partial_shift``
   * - ``REGACC`` update while an access is pending
     - Discarded, flagged in the next capture
     - TAP
     -
   * - Core reset during a TAP access
     - Not performed, reported as an error with read data 0, never replayed
     - Clocks and resets
     - ``tap_reset_reject``, ``tap_regacc``
   * - Core reset during an APB transfer
     - The transfer completes after the reset as if started then
     - Clocks and resets
     - ``reset_mid_command``
