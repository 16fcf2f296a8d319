Chengde-MBIST interface specification
=====================================

Chengde-MBIST tests, diagnoses and repairs the embedded SRAMs of a chip. Each
memory sits behind a collar that takes it over in test mode. Collars are
grouped, and each group has a sequencer with four contexts that broadcast march
operations to the collars of their batches, one operation per cycle. A central
scheduler launches batches under a power budget, and a host drives everything
through APB or JTAG.

This document gives what is seen at the top-level ports and registers, in
enough detail to write the reference model and the tests from it. Internal
formats that the units share (the op word and the element descriptor) are
given at the end, because the collar behaviour is defined in their terms.

Sizes
-----

The packages ``cmb_pkg`` (types, encodings, memory-type table) and
``cmb_cfg_pkg`` (the instance table of one build) fix every size. Each build
has its own ``cmb_cfg_pkg``, picked by its file list.

.. list-table:: Memory types
   :header-rows: 1

   * - type
     - number
     - words x bits
     - ports
     - mux
     - rows
     - spare rows / cols
     - latency
     - organization
     - weight
     - write mask
     - row twist
     - column reverse
     - odd mirror
   * - spad
     - 0
     - 4,096 x 144
     - 1RW
     - 4
     - 1,024
     - 2 / 2
     - 2
     - interleaved
     - 8
     - 16 x 9
     - yes
     - no
     - yes
   * - cache
     - 1
     - 8,192 x 64
     - 1RW
     - 8
     - 1,024
     - 4 / 2
     - 3
     - interleaved
     - 6
     - 8 x 8
     - no
     - yes
     - no
   * - buf
     - 2
     - 1,536 x 128
     - 1RW
     - 4
     - 384
     - 2 / 1
     - 2
     - interleaved
     - 6
     - none
     - yes
     - yes
     - no
   * - fifo
     - 3
     - 2,048 x 72
     - 1R1W
     - 4
     - 512
     - 2 / 1
     - 1
     - sub-array
     - 4
     - 8 x 9
     - no
     - no
     - yes
   * - rf
     - 4
     - 256 x 256
     - 1RW
     - 1
     - 256
     - none
     - 1
     - adjacent
     - 3
     - 32 x 8
     - no
     - no
     - no
   * - ta
     - 5
     - 64 x 16
     - 1RW
     - 4
     - 16
     - 2 / 2
     - 1
     - interleaved
     - 2
     - 2 x 8
     - yes
     - yes
     - yes
   * - tb
     - 6
     - 40 x 8
     - 1RW
     - 2
     - 20
     - 2 / 1
     - 3
     - adjacent
     - 1
     - none
     - yes
     - no
     - no
   * - tc
     - 7
     - 32 x 12
     - 1R1W
     - 2
     - 16
     - 1 / 1
     - 2
     - sub-array
     - 1
     - 2 x 6
     - no
     - no
     - yes
   * - td
     - 8
     - 16 x 4
     - 1RW
     - 2
     - 8
     - none
     - 1
     - adjacent
     - 1
     - 4 x 1
     - no
     - no
     - no
   * - la
     - 9
     - 256 x 32
     - 1RW
     - 2
     - 128
     - 4 / 2
     - 1
     - adjacent
     - 1
     - none
     - no
     - no
     - no
   * - lb
     - 10
     - 2,048 x 39
     - 1RW
     - 2
     - 1,024
     - none
     - 1
     - adjacent
     - 2
     - none
     - no
     - no
     - no
   * - lc
     - 11
     - 256 x 256
     - 1RW
     - 1
     - 256
     - none
     - 1
     - adjacent
     - 3
     - none
     - no
     - no
     - no
   * - ld
     - 12
     - 128 x 64
     - 1R1W
     - 2
     - 64
     - none
     - 1
     - adjacent
     - 2
     - 8 x 8
     - no
     - no
     - no
   * - brom
     - 13
     - 8,192 x 32
     - ROM
     - 8
     - 1,024
     - none
     - 2
     - adjacent
     - 3
     - none
     - no
     - yes
     - no
   * - lrom
     - 14
     - 1,536 x 80
     - ROM
     - 4
     - 384
     - none
     - 3
     - adjacent
     - 4
     - none
     - yes
     - no
     - no
   * - ra
     - 15
     - 48 x 24
     - ROM
     - 2
     - 24
     - none
     - 1
     - adjacent
     - 1
     - none
     - yes
     - no
     - no
   * - rb
     - 16
     - 48 x 40
     - ROM
     - 4
     - 12
     - none
     - 3
     - adjacent
     - 1
     - none
     - no
     - yes
     - no
   * - te
     - 17
     - 48 x 10
     - 1R1W
     - 4
     - 12
     - 1 / 1
     - 2
     - interleaved
     - 1
     - 2 x 5
     - yes
     - yes
     - no
   * - tf
     - 18
     - 32 x 16
     - 1RW
     - 2
     - 16
     - 1 / 1
     - 1
     - interleaved
     - 1
     - 2 x 8
     - no
     - yes
     - no
   * - tg
     - 19
     - 24 x 8
     - 1RW
     - 2
     - 12
     - none
     - 2
     - adjacent
     - 1
     - none
     - yes
     - no
     - no
   * - th
     - 20
     - 16 x 12
     - 1R1W
     - 2
     - 8
     - none
     - 3
     - sub-array
     - 1
     - 2 x 6
     - no
     - no
     - yes
   * - ea
     - 21
     - 32 x 26
     - 1RW
     - 2
     - 16
     - 1 / 1
     - 1
     - interleaved
     - 1
     - 2 x 13
     - no
     - yes
     - no
   * - eb
     - 22
     - 48 x 22
     - 1R1W
     - 4
     - 12
     - 1 / 1
     - 3
     - adjacent
     - 1
     - none
     - yes
     - no
     - yes

Types ta to td, te, tf to th, ea and eb exist for tests. Types spad, cache,
buf, fifo, lb, tf, tg, th, ea and eb are transparent-capable (see "Transparent
in-field test"). Types spad, fifo, lb, ea and eb carry a SECDED code (see
"ECC-aware testing"); ea (two codewords, latency 1) and eb (one codeword,
two-port, latency 3) exist for its tests. Type te is a two-port type with both
scrambles and a row count that is not a power of two, for the paired-read
tests. Type fa (8 x 4, 1RW, mux 1, 8 rows, one
spare row and one spare column, latency 1, adjacent) exists only for the
repair-pass proof and lies past ``NUM_TYPES``, so no build, per-type table or
scheduler sees it. Types la to ld have the shapes of the ASAP7
platform macros that the layout build places (``fakeram7_256x32``,
``fakeram7_2048x39``, ``fakeram7_256x256`` and ``fakeregfile_128x64``). These
macros have no redundancy. Type la still has the spares of the cache type, so
that an analyzer with 15 sub-analyzers, a repair register and a chain segment
go through layout. Its repair port leaves the layout top as ports of its own,
and the simulation model of ``fakeram7_256x32`` applies it. The other three
types have no spares. The builds are:

.. list-table:: Builds
   :header-rows: 1

   * - build
     - file list
     - groups x collars
     - memory types by memory number
   * - chip
     - ``rtl/chip.f``
     - 8 x 24
     - groups 0 to 3: 8 spad, 4 buf, 4 fifo, 8 rf; groups 4 to 7: 8 cache,
       4 spad, 4 fifo, 8 rf
   * - tb_one
     - ``rtl/tb_one.f``
     - 1 x 4
     - ta, tb, tc, td
   * - tb_mix
     - ``rtl/tb_mix.f``
     - 2 x 3
     - buf, rf, tb, fifo, ta, td
   * - pnr
     - ``rtl/pnr.f``
     - 1 x 4
     - la, lb, lc, ld
   * - tb_rom
     - ``rtl/tb_rom.f``
     - 2 x 4
     - brom, ra, rb, ta, lrom, ra, tc, td
   * - tb_pair
     - ``rtl/tb_pair.f``
     - 1 x 5
     - fifo, te, tc, ta, tb
   * - tb_tran
     - ``rtl/tb_tran.f``
     - 2 x 4
     - tf, tg, th, ta, tf, ra, td, tg
   * - tb_ecc
     - ``rtl/tb_ecc.f``
     - 2 x 4
     - ea, eb, spad, tf, eb, ea, fifo, rf

Memory number m belongs to group ``m / NUM_COLLARS`` at collar
``m % NUM_COLLARS``.

Types brom to rb are read-only memories (kind ROM in ``cmb_pkg``). A ROM has
one read port, no spares and no write mask, and is tested by reading every
word into a signature register (see "ROM signatures"). Types brom and lrom are
ROM shapes a chip may carry, and ra (narrower than 32 bits) and rb (wider)
exist for tests. The chip build holds no ROM. The ROM content of the tb_rom
build, and the golden signatures in its ``cmb_cfg_pkg``, are generated by
``dv/bin/gen_rom`` from a fixed seed in ``dv/tests/cases/rom/tb_rom.cfg``.
Each ROM type has a signature polynomial of its own width, taken from the
table of maximal-length taps in the application note Efficient Shift
Registers, LFSR Counters, and Long Pseudo-Random Sequence Generators (Xilinx
XAPP052):

.. list-table:: ROM signature polynomials
   :header-rows: 1

   * - type
     - width
     - polynomial
   * - brom
     - 32
     - x^32 + x^22 + x^2 + x + 1
   * - lrom
     - 80
     - x^80 + x^79 + x^43 + x^42 + 1
   * - ra
     - 24
     - x^24 + x^23 + x^22 + x^17 + 1
   * - rb
     - 40
     - x^40 + x^38 + x^21 + x^19 + 1

The tb_rom build's instance table, generated by ``dv/bin/gen_rom``, holds
these golden signatures under select 10:

.. list-table:: Golden signatures of tb_rom
   :header-rows: 1

   * - memory
     - type
     - golden signature
   * - 0
     - brom
     - 0x2556_DD78
   * - 1
     - ra
     - 0x20_FA84
   * - 2
     - rb
     - 0x62_8978_40B7
   * - 4
     - lrom
     - 0xE60F_C44F_BFE1_832A_6698
   * - 5
     - ra
     - 0xCF_4CFE

A two-port type also has a paired weight, which the scheduler charges instead
of its weight when the program has paired writes for it (see "Scheduling").
In a paired element such a memory reads and writes in the same cycle, so it
draws about twice the power its weight stands for. Other types are never
charged a paired weight.

.. list-table:: Paired weights
   :header-rows: 1

   * - type
     - weight
     - paired weight
   * - fifo
     - 4
     - 8
   * - tc
     - 1
     - 2
   * - ld
     - 2
     - 4
   * - te
     - 1
     - 2
   * - th
     - 1
     - 2

Top-level ports
---------------

``cmb_top`` has flat ports only. Per-memory buses are packed arrays indexed by
memory number, at the widths of ``cmb_pkg`` (address 13, data 256, mask 32,
row 10, IO 8, 4 spare rows, 2 spare columns). A memory uses the low bits of
each field. In test mode the collar drives the unused bits 0. In functional
mode every bit passes through as the functional side drives it.

.. list-table:: Clock, reset and host ports
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - test logic, collars and APB clock, 425 MHz
   * - ``rst_n``
     - in
     - 1
     - system reset, active low; asserted asynchronously, released through a
       synchronizer, so the logic sees a synchronous reset
   * - ``tck``
     - in
     - 1
     - JTAG clock, up to 50 MHz
   * - ``trst_n``
     - in
     - 1
     - JTAG reset, active low, asynchronous
   * - ``tms``, ``tdi``
     - in
     - 1
     - JTAG mode select and data in, sampled on the rising edge of ``tck``
   * - ``tdo``
     - out
     - 1
     - JTAG data out, changes on the falling edge of ``tck``
   * - ``tdo_en``
     - out
     - 1
     - high in Shift-IR and Shift-DR
   * - ``paddr``
     - in
     - 12
     - APB4 address (byte address, bits 1:0 ignored)
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes; a write with any strobe low is refused
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``pready``
     - out
     - 1
     - APB4 ready; low during system reset
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pslverr``
     - out
     - 1
     - APB4 error response
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_EN)``, low while ``rst_n`` is low
   * - ``repair_ready``
     - out
     - 1
     - the power-up repair load has finished

.. list-table:: eFuse macro ports
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``efuse_addr``
     - out
     - 8
     - word address (256 words of 32 bits)
   * - ``efuse_rd``
     - out
     - 1
     - read strobe; data valid on ``efuse_rdata`` two cycles later
   * - ``efuse_rdata``
     - in
     - 32
     - read data
   * - ``efuse_pgm``
     - out
     - 1
     - program pulse for the bit at ``efuse_addr``, ``efuse_bit``
   * - ``efuse_bit``
     - out
     - 5
     - bit within the word to program

.. list-table:: Per-memory ports (index m = memory number)
   :header-rows: 1

   * - port
     - dir
     - width per memory
     - description
   * - ``func_rd_en``, ``func_wr_en``
     - in
     - 1
     - functional read and write enables
   * - ``func_rd_addr``, ``func_wr_addr``
     - in
     - 13
     - functional addresses
   * - ``func_wr_data``
     - in
     - 256
     - functional write data
   * - ``func_wr_mask``
     - in
     - 32
     - functional write mask, one bit per byte
   * - ``func_rd_data``
     - out
     - 256
     - the macro's read data, passed through
   * - ``mem_test``
     - out
     - 1
     - the memory is taken over by a test
   * - ``mem_req``
     - out
     - 1
     - request for the memory in INFIELD mode (see "Request and grant")
   * - ``mem_grant``
     - in
     - 1
     - grant from the functional logic, read in INFIELD mode only
   * - ``mem_rd_en``, ``mem_wr_en``
     - out
     - 1
     - macro read and write enables
   * - ``mem_rd_addr``, ``mem_wr_addr``
     - out
     - 13
     - macro addresses
   * - ``mem_wr_data``
     - out
     - 256
     - macro write data
   * - ``mem_wr_mask``
     - out
     - 32
     - macro write mask
   * - ``mem_rd_data``
     - in
     - 256
     - macro read data
   * - ``mem_rep_row_en``
     - out
     - 4
     - spare row enables
   * - ``mem_rep_row``
     - out
     - 4 x 10
     - physical row replaced by each spare row
   * - ``mem_rep_col_en``
     - out
     - 2
     - spare column enables
   * - ``mem_rep_col_io``
     - out
     - 2 x 8
     - data bit (IO) replaced by each spare column

Memory bus rules
~~~~~~~~~~~~~~~~

Every macro, single-port or two-port, takes reads on the read port (``rd_en``,
``rd_addr``) and writes on the write port (``wr_en``, ``wr_addr``,
``wr_data``, ``wr_mask``). A single-port macro must never see both enables in
one cycle. A two-port macro sees both only for a write with its paired read
(see "Paired reads"), and never at one address. Read data appears on
``rd_data`` exactly the type's read latency L cycles after the cycle in which
``rd_en`` was high at a rising edge of ``clk``. Write mask bit j enables bits
``[j*b +: b]``, with b the type's byte width. A type without a write mask
ignores ``wr_mask``, and the collar drives it 0 there. A ROM returns word a of
its content for a read at address a and has no write port: its collar drives
``mem_wr_en``, ``mem_wr_addr``, ``mem_wr_data`` and ``mem_wr_mask`` 0 in both
modes, and passes only the functional read requests through.

In functional mode (``mem_test`` low) every ``mem_*`` request output equals the
matching ``func_*`` input combinationally, with no register on the way.
``func_rd_data`` always equals ``mem_rd_data``. In test mode the collar drives
the macro from its own registers and ignores the ``func_*`` inputs.

The repair port outputs hold the repair register of each repairable collar in
both modes. A spare row replaces one physical row (every column select in it).
A spare column replaces one IO in every row, spare rows included, so a cell
under both lies in the spare column. Where two enabled spares of one kind name
the same row or IO, the higher-numbered one wins. A spare drives its enable
pin (``rep_row_en`` or ``rep_col_en``) high when its enable bit is set and its
retired bit is clear, so a retired spare is off at the macro. Collars of types
without spares drive the repair port 0.

Clocks and resets
-----------------

``clk`` clocks everything except the TAP and the TCK half of the JTAG bridge.
Every flop uses a synchronous reset, except the TAP controller and its
instruction register, which ``trst_n`` resets asynchronously as IEEE 1149.1
requires. The only clock crossings are the JTAG bridge and the reset-state
signals beside it, and they sit behind ``cmb_sync`` wrappers.

System reset alone (``rst_n`` low)
   Every register returns to its reset value, every test stops and every
   memory returns to functional mode at the first rising edge of ``clk`` with
   reset asserted. A macro op already at the pins completes at that edge. The
   group sequencers take their reset through one register and follow an edge
   later, which cannot be seen at the ports (doc/group.rst). ``pready``
   is low while reset is asserted, so no APB transfer completes. A transfer
   that the master keeps open through the reset completes after it, and a
   write then takes effect as in any other cycle. Every repair
   register returns to all spares off, so soft repairs and the pass counts of
   a repair run are lost, and the power-up repair load then restores the fused
   spares. A JTAG access
   open at the time, or started during reset, is reported as not done
   (``JST_NONE``) and is never executed later. After reset ends, the system
   side of the bridge ignores a request that is already high until it has
   seen it low once, and keeps its reset indication towards the TCK side
   asserted until then. So an access open during a system reset, however
   short and even with TCK stopped, is always reported as not done. When no
   access is open, a reset that the TCK side did not sample changes nothing
   that it shows. The TCK side sees the end of a reset through a
   synchronizer, so for an access whose Update-DR comes within two TCK
   periods after ``rst_n`` rises either outcome may be seen: reported as not
   done, or executed once.

JTAG reset alone (``trst_n`` low, or Test-Logic-Reset)
   Only the TAP and its registers reset. A running test, including one in a
   retention delay or in its repair passes, continues and finishes normally. An access already handed
   to the system side completes there once, and its answer is discarded.
   Until the TCK side has seen the acknowledge low after the reset, a scan
   captures ``JST_PENDING`` and its Update-DR starts nothing. The controller
   follows TMS from the first rising edge of ``tck`` after ``trst_n`` rises.

Power-up
   The flops hold unknown values from power-on until the first rising edge
   of ``clk`` with ``rst_n`` low. Four outputs are gated by the reset
   synchronizer's output, which falls as soon as ``rst_n`` falls, so they
   are low from that moment with no clock running and at every later moment
   while reset is asserted: ``efuse_pgm``, ``efuse_rd``, ``irq`` and
   ``repair_ready``. The eFuse strobes are gated because the macro takes them
   as levels, and a program strobe needs no clock to blow a fuse. ``irq`` is
   gated because the core that takes it may run on another clock and be out
   of reset first. A strobe or interrupt that is high when ``rst_n`` falls
   drops at once, and a program pulse cut this way is short, so its fuse is
   not blown.

   The other outputs are not gated, because their unknown values do no harm
   before the first edge. ``mem_test``, the ``mem_*`` requests and the repair
   port act only through the macros, which are clocked by ``clk`` and do
   nothing without an edge. At the first edge in reset a macro can take one
   request from a collar whose mode register was unknown, but its contents
   are undefined at power-up anyway, and at that edge ``mem_test`` falls and
   the repair port turns to all spares off until the repair load. A
   functional user waits for ``repair_ready`` in any case, since a memory
   used before it has no repairs. ``pready`` is sampled at ``clk`` edges
   only, and ``tdo`` and ``tdo_en`` belong to ``trst_n``. The
   ``efuse_addr`` and ``efuse_bit`` values matter only under a strobe.

   TCK may stay stopped from power-on until after the system reset. The first
   REGACC capture after the TAP reset then shows not done (``JST_NONE``) with
   address and data 0, and the first read or write runs.

Repair-ready
   ``repair_ready`` rises after the power-up repair load that follows every
   system reset (see "Power-up load" below). Until then START and BURN are
   refused with NOT_READY and STATUS.FUSE_BUSY is set. With an empty array
   the load reads all 256 words and takes about a thousand cycles.

Register map
------------

Registers are 32 bits wide at word addresses. An access to an address not
listed here, a write to a read-only register, or a write with a strobe low is
refused: APB answers with ``pslverr`` and JTAG with ``JST_ERR``, the read data
is 0, and nothing changes. A refused write has no effect. "Refused while
busy" means refused while STATUS.BUSY is set.

.. list-table:: Registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x434D_0100
     - block identifier
   * - 0x004
     - CTRL
     - WO
     - 0
     - commands, see below; reads return 0
   * - 0x008
     - STATUS
     - RO
     - see fields
     - [0] BUSY, [1] DONE, [2] PAUSED, [3] ABORTED, [4] PASS, [5] FAIL,
       [6] LOG_FULL, [7] REPAIR_READY, [8] FUSE_BUSY, [9] ERROR
   * - 0x00C
     - ERROR
     - RW1C
     - 0
     - [0] PROG_ERR, [1] BUDGET_ERR, [2] NOT_READY, [3] CMD_ERR,
       [4] BURN_ERR, [5] IMAGE_ERR, [6] MODE_ERR, [7] GRANT_ERR
   * - 0x010
     - MODE
     - RW, refused while busy
     - 0x0000_0300
     - [1:0] DIAG_MODE (0 go/no-go, 1 first fail, 2 full log), [4]
       REPAIR_MODE (soft repair and re-test), [5] TRANSPARENT, [6] INFIELD
       (see "Transparent in-field test"), [7] ECC_LOG (records of types with
       a code carry syndromes and classes, see "ECC-aware testing"), [11:8]
       MAX_PASSES (passes per memory in repair mode, counting the first; 0
       acts as 1)
   * - 0x014
     - BUDGET
     - RW, refused while busy
     - 0x0000_FFFF
     - [15:0] test-power budget in weight units
   * - 0x018
     - PROG_SEL
     - RW, refused while busy
     - 2
     - [3:0] program: 0 program RAM, 1 to 14 a ROM program (see Built-in
       programs)
   * - 0x01C
     - IRQ_EN
     - RW
     - 0
     - [0] DONE, [1] LOG_FULL, [2] ERROR
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] DONE, [1] LOG_FULL, [2] ERROR
   * - 0x024
     - CYCLES_LO
     - RO
     - 0
     - [31:0] of the test cycle count
   * - 0x028
     - CYCLES_HI
     - RO
     - 0
     - [7:0] bits 39:32 of the test cycle count
   * - 0x02C
     - SESSIONS
     - RO
     - 0
     - [9:0] batches launched by the last START, re-test batches included
   * - 0x030
     - GROUP_FAIL
     - RO
     - 0
     - bit g: a memory of group g failed in the last test and was not
       repaired (see "Repair passes")
   * - 0x034
     - PERIOD
     - RW
     - 0
     - [15:0] period timer in units of 65,536 cycles, 0 off; a write
       restarts the count (see "Period timer")
   * - 0x038
     - TIMER_RUNS
     - RO
     - 0
     - [15:0] expiries that started a run, saturating at 65,535
   * - 0x03C
     - TIMER_OVERRUNS
     - RO
     - 0
     - [15:0] expiries that started nothing, saturating at 65,535
   * - 0x040 + 4w, w = 0 to 7
     - MEM_EN[w]
     - RW, refused while busy
     - every present memory enabled
     - bit i enables memory 32w + i; bits of absent memories read 0 and
       ignore writes
   * - 0x060
     - LOG_DATA0
     - RO
     - 0
     - word 0 of the record at the head of the diagnosis log (see
       "Diagnosis records"), 0 when the log is empty; a read also takes the
       reading master's snapshot of the head record (see "Reading the log")
   * - 0x064, 0x068
     - LOG_DATA1, LOG_DATA2
     - RO
     - 0
     - words 1 and 2 of the reading master's snapshot, 0 when the snapshot
       was taken of an empty log; reading has no side effect
   * - 0x06C
     - LOG_STATUS
     - RO
     - 0x0000_0100
     - [5:0] COUNT, records in the log (0 to 32); [8] DRAINED; [9] LOG_FULL,
       the same bit as STATUS.LOG_FULL
   * - 0x070
     - LOG_POP
     - WO
     - 0
     - a write with bit 0 set removes the head record if the writing master
       holds a live snapshot of it, and is refused otherwise (see "Reading
       the log"); a write with bit 0 clear does nothing; other bits are
       ignored; accepted while busy; reads return 0
   * - 0x074
     - GRANT_TIMEOUT
     - RW, refused while busy
     - 0x0000_1000
     - [15:0] cycles from a launch in INFIELD mode to the grant deadline
       (0 acts as 1)
   * - 0x078
     - GRANT_ERRS
     - RO
     - 0
     - [7:0] memories that reported GRANT_TIMEOUT or GRANT_LOST since the
       last accepted START, saturating at 255
   * - 0x080
     - RESULT_SEL
     - RW
     - 0
     - [7:0] memory number; a write fetches that memory's results and
       completes once they are in RESULT_STATUS, RESULT_REPAIR_ROW,
       RESULT_REPAIR_COL, RESULT_ECC and RESULT_COLFAIL; a number beyond the
       table is refused
   * - 0x084
     - RESULT_STATUS
     - RO
     - 0
     - [0] TESTED, [1] FAIL, [2] REPAIRED, [3] UNREPAIRABLE, [7:4] PASSES,
       [8] GRANT_TIMEOUT, [9] GRANT_LOST, [25:16] SESSION
   * - 0x088, 0x08C
     - RESULT_REPAIR_ROW[k], k = 0 to 1
     - RO
     - 0
     - spare rows 2k (bits 11:0) and 2k+1 (bits 27:16), each [9:0] physical
       row, [10] enable, [11] retired
   * - 0x090
     - RESULT_REPAIR_COL
     - RO
     - 0
     - spare columns 0 (bits 9:0) and 1 (bits 25:16), each [7:0] IO,
       [8] enable, [9] retired
   * - 0x094
     - RESULT_ECC[0]
     - RO
     - 0
     - [15:0] CE, [31:16] DUE: failing codeword reads by class (see
       "ECC-aware testing"), 0 on a type without a code
   * - 0x098
     - RESULT_ECC[1]
     - RO
     - 0
     - [15:0] MISCORRECTED, [31:16] UNDETECTED, as RESULT_ECC[0]
   * - 0x0A0 + 4w, w = 0 to 7
     - RESULT_COLFAIL[w]
     - RO
     - 0
     - bits 32w+31 to 32w of the column-fail vector, or of a ROM's
       signature
   * - 0x0C0
     - FUSE_PULSE
     - RW, refused while a burn runs
     - 0x0000_1000
     - [15:0] program pulse width in cycles (0 counts as 1)
   * - 0x0C4
     - FUSE_STATUS
     - RO
     - 0
     - [7:0] IMAGES, [15:8] BAD_IMAGES, [24:16] NEXT_WORD,
       [27:25] BURN_RESULT, see below
   * - 0x400 + 16e + 4w
     - PROG_RAM[e][w]
     - RW, writes refused while busy
     - 0
     - word w (0 to 3) of program RAM element e (0 to 31)

CTRL commands
~~~~~~~~~~~~~

A CTRL write must hold exactly one of bits 5:0 and zeros elsewhere. Any other
value is refused and sets ERROR.CMD_ERR.

.. list-table:: Commands
   :header-rows: 1

   * - bit
     - command
     - outcome
   * - 0
     - START
     - Refused (error response, ERROR.NOT_READY) before repair-ready. Refused
       (error response) while busy or while a burn runs. Otherwise accepted: DONE, ABORTED, PASS,
       FAIL, GROUP_FAIL, SESSIONS, the cycle count and every memory's results
       clear, BUSY sets, and the program is checked. A program error or a
       budget error sets the matching ERROR bit, raises IRQ_STATUS.ERROR,
       clears BUSY and runs nothing. Otherwise batches launch until every
       enabled memory has run once, and in repair mode until every re-test
       has run; then BUSY clears, DONE sets and IRQ_STATUS.DONE rises. With
       no memory enabled DONE follows at once.
   * - 1
     - ABORT
     - While busy: every context stops at its next op boundary, ops in flight
       complete, memories return to functional mode, no further batch
       launches (pending re-tests included), then BUSY clears and ABORTED and
       DONE set (IRQ_STATUS.DONE rises). Repair passes cut short are dropped,
       see "Repair passes". A batch can still launch in the cycle in which
       the command is accepted, so ``mem_test`` can rise up to 5 cycles after
       that cycle. It counts as launched and issues no op. While idle: no
       effect.
   * - 2
     - PAUSE
     - While busy: every context holds at its next op boundary; a context in a
       retention delay keeps counting and holds at the first op after the
       delay; no batch launches. A batch can still launch in the cycle in
       which the command is accepted, so ``mem_test`` can rise up to 5 cycles
       after that cycle. It counts as launched and holds before its first op.
       PAUSED sets once every running context is held with nothing in flight
       and no repair analysis is still finishing. While idle or paused: no
       effect.
   * - 3
     - RESUME
     - While paused or pausing: issue and launches go on from where they
       stopped, and PAUSED clears. Otherwise no effect.
   * - 4
     - CONTINUE
     - While LOG_FULL is set and LOG_STATUS.DRAINED is set in the cycle the
       command takes effect: LOG_FULL clears and the contexts held by it go
       on from their next op. Otherwise no effect (the engine stays held, and
       the host writes CONTINUE again once DRAINED is set). See "Log full and
       CONTINUE".
   * - 5
     - BURN
     - Refused (error response, ERROR.NOT_READY) before repair-ready.
       Refused (error response) while busy or while a burn runs. Otherwise
       accepted: STATUS.FUSE_BUSY sets and the burn runs as "BURN" below
       describes; FUSE_STATUS.BURN_RESULT reads 0 until it ends.

Write-one-to-clear bits (ERROR, IRQ_STATUS) are set by every event, also when
already set, and an event wins over a clearing write in the same cycle. A
STATUS, ERROR or IRQ_STATUS read includes the events of its own cycle. The
results window (RESULT_STATUS, RESULT_REPAIR_ROW, RESULT_REPAIR_COL,
RESULT_ECC and RESULT_COLFAIL) holds the results of the last RESULT_SEL fetch, as they stood
when the fetch completed, and reads 0 after an accepted START until the next
fetch.

The end of a run is decided by STATUS.BUSY as the command's own cycle reads
it. An ABORT accepted in a cycle in which BUSY reads 1 always ends the run
with ABORTED and DONE set and PASS clear, also when that is the last cycle of
the run. In the cycle in which DONE sets BUSY reads 0, so an ABORT or PAUSE
there has no effect and a START or a program RAM write is accepted. A PAUSE
accepted after the last op of the run has issued holds nothing: the run ends
with DONE as usual and needs no RESUME. PAUSED may be seen set before DONE in
that case, and it clears in the cycle after DONE sets.

STATUS.PASS is set with DONE when no memory failed, the test was not
aborted and no memory reported GRANT_TIMEOUT or GRANT_LOST. STATUS.FAIL is set as soon as any memory fails. In repair mode a
memory that REPAIRED marks does not count as failed for STATUS.PASS,
STATUS.FAIL and GROUP_FAIL, as "Repair passes" explains. STATUS.ERROR is the OR
of the ERROR register. The test cycle count is the number of cycles from the
second cycle after the one in which START is accepted to the cycle before DONE
sets (D - 2 when DONE sets D cycles after START's cycle), and it holds its
value until the next START.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

APB and JTAG share the register block through a fixed-priority arbiter: when
both present a request in one cycle, APB goes first, and a waiting JTAG
request is served before a second APB access. Each access is atomic, so the
order between the two masters is their arrival order with that rule. A
command written while another is still in progress is handled in the state
it finds: PAUSE then ABORT aborts; START during an ABORT drain is refused
because BUSY is still set. A RESULT_SEL write while busy is served and returns
the results as they stand. Both masters may drain the diagnosis log at once,
and "Reading the log" gives the outcome of every interleaving of their
accesses.

JTAG access
-----------

The TAP is an IEEE 1149.1 controller with a 4-bit instruction register.
Capture-IR loads 0b0001. Test-Logic-Reset selects IDCODE.

.. list-table:: Instructions
   :header-rows: 1

   * - code
     - name
     - data register
   * - 0x1
     - IDCODE
     - 32 bits, 0x1C3B_0001
   * - 0x8
     - REGACC
     - 50 bits, register access
   * - 0xF
     - BYPASS
     - 1 bit
   * - others
     - BYPASS
     - 1 bit

The REGACC register is shifted least significant bit first.

.. list-table:: REGACC data register
   :header-rows: 1

   * - bits
     - shifted in (Update-DR)
     - captured (Capture-DR)
   * - 31:0
     - write data
     - read data of the last access if it was a completed read, else 0
   * - 43:32
     - register byte address
     - address of the last access
   * - 47:44
     - ignored
     - 0
   * - 49:48
     - command: 0 none, 1 read, 2 write, 3 none
     - status of the last access: 0 OK, 1 error response, 2 pending,
       3 not done

Update-DR with a read or write command hands the access to the system side
at the next rising edge of TCK, so a TAP reset (TRST or Test-Logic-Reset)
before that edge drops it.
The next Capture-DR reports its status. A scan that captured pending starts no
access at its Update-DR, and the answer stays for a later capture, so the host
repeats that scan's request. A scan with command none starts nothing and is
how the host polls. Status "not done" means the access was dropped because of
a system reset, or that no access has been made since the TAP reset.

Program format
--------------

A program is a list of march elements, ended by an END element. The program
RAM holds 32 elements of 128 bits, read and written as four words. Word 0
holds bits 31:0.

.. list-table:: Element fields
   :header-rows: 1

   * - bits
     - field
     - values
   * - 1:0
     - kind
     - 0 march, 1 retention delay, 2 end, 3 reserved
   * - 3:2
     - order
     - 0 up, 1 down, 2 either (runs up), 3 reserved
   * - 4
     - walk
     - 0 fast column, 1 fast row
   * - 5
     - complement
     - 1: alternate each address with its mirror
   * - 9:6
     - op count
     - 1 to 8
   * - 13:10
     - background set
     - 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe, 4 uCFst,
       5 rCFst, 6 crCFst, 7 cCFst, 8 uCFdst levels, 9 crCFdst
   * - 15:14
     - background index mode
     - 0 fixed, 1 loop (iteration plus index), 2 the loop's last level,
       3 reserved
   * - 25:16
     - background index
     - fixed index, or offset in loop mode
   * - 27:26
     - intra-word class
     - 0 always, 1 skip on sub-array types, 2 adjacent types only,
       3 reserved
   * - 56
     - class invert
     - 1: the element runs on exactly the types that its class skips
   * - 28
     - loop begin
     - first element of the loop body
   * - 29
     - loop end
     - last element of the loop body
   * - 31:30
     - loop count mode
     - 0 fixed, 1 ceil(log2 B) plus count, 2 B plus count, 3 reserved
   * - 39:32
     - loop count
     - fixed count, or the amount added in modes 1 and 2
   * - 47:40
     - hammer count
     - a hammer op is issued max(1, count) times in a row
   * - 51:48
     - mask pattern
     - byte j of a masked op is enabled when bit (j mod 4) is set
   * - 55:52
     - delay shift
     - a delay lasts ``delay_count << delay_shift`` cycles
   * - 57
     - signature
     - 1: a signature element, in which only ROM types take part
   * - 60:58
     - pair
     - 0 off, 1 column + 1, 2 column - 1, 3 row + 1, 4 row - 1,
       5 to 7 reserved
   * - 62:61
     - pair source
     - data source of the paired reads (0 D, 1 not D, 2 P, 3 not P)
   * - 63
     - reserved
     - 0
   * - 64+5k+4 : 64+5k
     - op k (k = 0 to 7)
     - [0] write, [2:1] data source (0 D, 1 not D, 2 P, 3 not P),
       [3] hammer, [4] byte mask
   * - 127:104
     - delay count
     - retention delay in cycles, before the shift

Only the first ``op count`` ops of an element are used. Fields a kind does not
use are ignored. A loop spans the elements from the one with loop begin to the
one with loop end, which may be the same element, and its count comes from the
loop-begin element. Loop marks are read on march elements only, and a delay
element between the marks is part of the loop body. Outside a loop, index mode
1 runs as iteration 0, and index mode 2 takes the element's own count mode and
count. Inside a loop both take the loop's. A program select other than 0 to 14
reads as elements of the reserved kind, so START is refused with PROG_ERR.

Program check
~~~~~~~~~~~~~

At START the selected program is checked before anything runs. It is refused
with PROG_ERR when any of these hold:

- no END element within the program's length (32 elements in RAM);
- a reserved kind, order, index mode, intra-word class or count mode in a
  march element;
- a background set number above 9 in a march element;
- a march element with op count 0 or above 8;
- a loop end without an open loop, a loop begin inside an open loop, or END
  inside an open loop;
- a fixed-mode loop count of 0 on a loop-begin element;
- a signature element with a write op, an op with the hammer flag or an op
  with the byte-mask flag among its first ``op count`` ops;
- a march element with a reserved pair value;
- a paired march element (pair not 0) with complement, with the signature
  flag, or with a write op that has the byte-mask flag among its first
  ``op count`` ops;
- with MODE.TRANSPARENT set, any rule of "Transparent programs".

The check reads the elements in order and stops at the first END, so
elements after it are never checked or run.

It is refused with BUDGET_ERR when the charged weight of an enabled memory's
type (its paired weight where the program has paired writes for the type, see
"Scheduling") exceeds BUDGET. Only memories of the types that take part in at
least one march element of the program count here (see "Element passes"), so
an enabled ROM under March C- never refuses START, whatever its weight. Both
errors are reported together when both apply. For a program that the check
refuses, BUDGET_ERR counts the types of the march elements ahead of the first
refused element.

Built-in programs
~~~~~~~~~~~~~~~~~

The ROM holds fourteen programs. The bit-oriented tests (MATS+, March C- and
March LR) run on the solid background D = 0. The word-oriented tests append
an intra-word part to a bit-oriented one, as in Converting March Tests for
Bit-Oriented Memories into Tests for Word-Oriented Memories (Sections 5 and
6). The March C- conversions write and read every pattern of their set and
its inverse except the solid ones, which March C- already covers. The March LR
conversions follow the document's optimized March LR: two reads are added to
March LR, its final read is dropped, and each level of the sequence costs
seven ops in two elements, the first of which reads the previous level's
pattern (P). A final read checks the last level.

.. list-table:: ROM programs
   :header-rows: 1

   * - select
     - name
     - march notation
   * - 1
     - MATS+
     - ⇕(wD); ⇑(rD, w¬D); ⇓(r¬D, wD)
   * - 2
     - March C-
     - ⇕(wD); ⇑(rD, w¬D); ⇑(r¬D, wD); ⇓(rD, w¬D); ⇓(r¬D, wD); ⇕(rD)
   * - 3
     - March LR
     - ⇕(wD); ⇓(rD, w¬D); ⇑(r¬D, wD, rD, w¬D); ⇑(r¬D, wD);
       ⇑(rD, w¬D, r¬D, wD); ⇕(rD)
   * - 4
     - March LR, uCFdst word test
     - ⇕(wD); ⇓(rD, w¬D); ⇑(r¬D, wD, rD, rD, w¬D); ⇑(r¬D, wD);
       ⇑(rD, w¬D, r¬D, r¬D, wD); then for each uCFdst level
       ⇑(rP, wD, w¬D, r¬D); ⇓(r¬D, wD, rD); then ⇑(rD) on the last level
   * - 5
     - March C-, uCFst
     - March C-; then for each pattern j = 1 to ceil(log2 B) of set 4
       ⇕(wD, rD, w¬D, r¬D)
   * - 6
     - March C-, rCFst
     - March C-; then ⇕(wD, rD, w¬D, r¬D) on pattern 1 of set 5
   * - 7
     - March C-, crCFst
     - March C-; then for each pattern j = 1 to 3 of set 6
       ⇕(wD, rD, w¬D, r¬D)
   * - 8
     - March C-, cCFst
     - March C-; then for each pattern j = 1 to B of set 7
       ⇕(wD, rD, w¬D, r¬D)
   * - 9
     - March LR, crCFdst
     - as select 4 with the three levels of set 9
   * - 10
     - ROM signature
     - ⇑(r); ⇓(r), both signature elements
   * - 11
     - two-port inter-port
     - ⇕(wD); then for each relation x of column + 1, column - 1, row + 1
       and row - 1, four elements paired at x: ⇑(rD, w¬D); ⇑(r¬D, wD);
       ⇓(rD, w¬D); ⇓(r¬D, wD); then ⇕(rD)
   * - 12
     - transparent March C-
     - ⇑(r), ⇓(r) as signature elements; ⇑(rD, w¬D, r¬D); ⇑(r¬D, wD, rD);
       ⇓(rD, w¬D); ⇓(r¬D, wD); ⇕(rD)
   * - 13
     - transparent March LR
     - ⇑(r), ⇓(r) as signature elements; ⇓(rD, w¬D); ⇑(r¬D, wD, rD, w¬D);
       ⇑(r¬D, wD); ⇑(rD, w¬D, r¬D, wD); ⇕(rD)
   * - 14
     - transparent March C-, uCFst
     - select 12; then for each level j = 1 to ceil(log2 B) + 1 of set 4
       ⇕(rP, w¬D, r¬D, wD, rD)

Every element walks fast column with no complement, and every program ends
with an END element. The table below gives each element's fields, and fields
not listed there are 0 (no hammer, no byte mask, no delay). Elements 0 to 5 of
selects 5 to 8 are those of March C-, and elements 0 to 4 of select 9 are
those of select 4.

.. list-table:: ROM program elements
   :header-rows: 1

   * - select
     - element
     - order
     - ops
     - set, index mode, index
     - class
     - loop
   * - 1
     - 0, 1, 2
     - either, up, down
     - (wD), (rD, w¬D), (r¬D, wD)
     - 0, fixed, 0
     - 0
     - none
   * - 2
     - 0 to 5
     - either, up, up, down, down, either
     - (wD), (rD, w¬D), (r¬D, wD), (rD, w¬D), (r¬D, wD), (rD)
     - 0, fixed, 0
     - 0
     - none
   * - 3
     - 0 to 5
     - either, down, up, up, up, either
     - (wD), (rD, w¬D), (r¬D, wD, rD, w¬D), (r¬D, wD), (rD, w¬D, r¬D, wD),
       (rD)
     - 0, fixed, 0
     - 0
     - none
   * - 4
     - 0 to 4
     - either, down, up, up, up
     - (wD), (rD, w¬D), (r¬D, wD, rD, rD, w¬D), (r¬D, wD),
       (rD, w¬D, r¬D, r¬D, wD)
     - 0, fixed, 0
     - 0
     - none
   * - 4
     - 5
     - up
     - (rP, wD, w¬D, r¬D)
     - 8, loop, 1
     - 1
     - begin, count mode 1, count 0
   * - 4
     - 6
     - down
     - (r¬D, wD, rD)
     - 8, loop, 1
     - 1
     - end
   * - 4
     - 7
     - up
     - (rD)
     - 8, last level, 0
     - 1
     - none, count mode 1, count 1
   * - 4
     - 8
     - either
     - (rD)
     - 0, fixed, 0
     - 1, invert
     - none
   * - 5
     - 6
     - either
     - (wD, rD, w¬D, r¬D)
     - 4, loop, 1
     - 1
     - begin and end, count mode 1, count 0
   * - 6
     - 6
     - either
     - (wD, rD, w¬D, r¬D)
     - 5, fixed, 1
     - 2
     - none
   * - 7
     - 6
     - either
     - (wD, rD, w¬D, r¬D)
     - 6, loop, 1
     - 2
     - begin and end, count mode 0, count 3
   * - 8
     - 6
     - either
     - (wD, rD, w¬D, r¬D)
     - 7, loop, 1
     - 1
     - begin and end, count mode 2, count 0
   * - 9
     - 5
     - up
     - (rP, wD, w¬D, r¬D)
     - 9, loop, 1
     - 2
     - begin, count mode 0, count 3
   * - 9
     - 6
     - down
     - (r¬D, wD, rD)
     - 9, loop, 1
     - 2
     - end
   * - 9
     - 7
     - up
     - (rD)
     - 9, fixed, 3
     - 2
     - none
   * - 9
     - 8
     - either
     - (rD)
     - 0, fixed, 0
     - 2, invert
     - none
   * - 10
     - 0, 1
     - up, down
     - (rD), (rD), signature
     - 0, fixed, 0
     - 0
     - none
   * - 11
     - 0 to 17
     - see the next table
     - see the next table
     - 0, fixed, 0
     - 0
     - none
   * - 12, 13
     - 0 to 6
     - see "Built-in transparent programs"
     - see "Built-in transparent programs"
     - 0, fixed, 0
     - 0
     - none
   * - 14
     - 0 to 7
     - see "Built-in transparent programs"
     - see "Built-in transparent programs"
     - 0, fixed, 0 (element 7: see "Built-in transparent programs")
     - 0 (element 7: 1)
     - none (element 7: see "Built-in transparent programs")

Element 7 of select 4 sits outside the loop, so its last-level index comes
from its own count (ceil(log2 B) plus 1) minus 1, which is the loop's last
level. Element 8 of selects 4 and 9 takes the place of March LR's final read
on the types that skip the intra-word part, so every write is read back on
every type. The March C- conversions need no such element because March C-
ends with a read.

Select 11 pairs each write of elements 1 to 16 with a read at a neighbour
(see "Paired reads"). Each relation runs in four elements, in both orders and
with both written values. Its pair sources follow the rule that a neighbour
not yet reached holds the value from before the element and a passed one
holds the element's written value, so each relation sees all four pairs of
written value and neighbour value (given in the table for D = 0):

.. list-table:: Elements of select 11
   :header-rows: 1

   * - element
     - order
     - ops
     - pair
     - pair source
     - (written, neighbour)
   * - 0
     - either
     - (wD)
     - off
     - ""
     - ""
   * - 1, 5, 9, 13
     - up
     - (rD, w¬D)
     - 1, 2, 3, 4
     - D, ¬D, D, ¬D
     - (1, 0) at + 1, (1, 1) at - 1
   * - 2, 6, 10, 14
     - up
     - (r¬D, wD)
     - 1, 2, 3, 4
     - ¬D, D, ¬D, D
     - (0, 1) at + 1, (0, 0) at - 1
   * - 3, 7, 11, 15
     - down
     - (rD, w¬D)
     - 1, 2, 3, 4
     - ¬D, D, ¬D, D
     - (1, 1) at + 1, (1, 0) at - 1
   * - 4, 8, 12, 16
     - down
     - (r¬D, wD)
     - 1, 2, 3, 4
     - D, ¬D, D, ¬D
     - (0, 0) at + 1, (0, 1) at - 1
   * - 17
     - either
     - (rD)
     - off
     - ""
     - ""

The elements are ordered by relation: 1 to 4 pair at column + 1, 5 to 8 at
column - 1, 9 to 12 at row + 1 and 13 to 16 at row - 1. The program is derived
from the two-port march tests March s2PF- and March d2PF of Hamdioui and van
de Goor, which apply operations on both ports in one cycle, at one address or
at two. With one read and one write port, and no read and write of one address
in a cycle, only the pairing of a write with a read at another cell remains,
so every write of the march is paired with a read at a neighbour, in every
relation and both orders. Every write is a transition, and the next element
reads it back, so a write that does not take is seen. A read disturbed by the
simultaneous write fails at the paired read itself.

The ops per word of a program on a type is the number of ops it issues at
each address over the whole program (its op count divided by its depth). It
depends on the width B through the loop counts and on the organization
through the intra-word classes. With L = ceil(log2 B):

.. list-table:: Ops per word
   :header-rows: 1

   * - select
     - general
     - spad (144, interleaved)
     - cache (64, interleaved)
     - buf (128, interleaved)
     - fifo (72, sub-array)
     - rf (256, adjacent)
     - B = 4
     - B = 8
     - B = 16
   * - 1
     - 5
     - 5
     - 5
     - 5
     - 5
     - 5
     - 5
     - 5
     - 5
   * - 2
     - 10
     - 10
     - 10
     - 10
     - 10
     - 10
     - 10
     - 10
     - 10
   * - 3
     - 14
     - 14
     - 14
     - 14
     - 14
     - 14
     - 14
     - 14
     - 14
   * - 4
     - 16+7L, or 16 on sub-array
     - 72
     - 58
     - 65
     - 16
     - 72
     - 30
     - 37
     - 44
   * - 5
     - 10+4L, or 10 on sub-array
     - 42
     - 34
     - 38
     - 10
     - 42
     - 18
     - 22
     - 26
   * - 6
     - 14 on adjacent, else 10
     - 10
     - 10
     - 10
     - 10
     - 14
     - 14
     - 14
     - 14
   * - 7
     - 22 on adjacent, else 10
     - 10
     - 10
     - 10
     - 10
     - 22
     - 22
     - 22
     - 22
   * - 8
     - 10+4B, or 10 on sub-array
     - 586
     - 266
     - 522
     - 10
     - 1034
     - 26
     - 42
     - 74
   * - 9
     - 37 on adjacent, else 16
     - 16
     - 16
     - 16
     - 16
     - 37
     - 37
     - 37
     - 37
   * - 10
     - 0 (2 on a ROM)
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - 11
     - 34 (0 on a ROM)
     - 34
     - 34
     - 34
     - 34
     - 34
     - 34
     - 34
     - 34
   * - 12
     - 13 (2 on a ROM), transparent mode only
     - 13
     - 13
     - 13
     - 13
     - \-
     - \-
     - 13
     - \-
   * - 13
     - 15 (2 on a ROM), transparent mode only
     - 15
     - 15
     - 15
     - 15
     - \-
     - \-
     - 15
     - \-
   * - 14
     - 18+5L, or 13 on sub-array (2 on a ROM), transparent mode only
     - 58
     - 48
     - 53
     - 13
     - \-
     - \-
     - 33
     - \-

The columns B = 4, 8 and 16 are for an adjacent type of that width, such as
the 16 x 4 test type. A type of another organization runs the figure of its
organization in the general column. A ROM takes part only in select 10, at 2
ops per word, and an SRAM type takes no part in it. On a two-port type select
11 also issues up to 16 paired reads per word, in the cycles of its writes,
which the table does not count. Selects 12 to 14 also leave write gaps (see
"Write gap" and "Built-in transparent programs"), which the table does not
count either. They run only on transparent-capable
types (a dash marks the others), and of the adjacent test types only tg (B =
8) is one. In transparent mode select 10 also runs its two signature elements
on every transparent-capable SRAM, at 2 ops per word.

Test execution
--------------

Each enabled memory runs the program once. A memory's op stream is the
sequence of its macro accesses, defined here independently of scheduling.

Element passes
~~~~~~~~~~~~~~

The program is run element by element. A loop body runs once for each
iteration i = 0, 1, ... up to the largest count among the memories of the
batch. A memory of width B has its own count for a loop: the loop count in
fixed mode, ceil(log2 B) plus the loop count in mode 1, B plus the loop count
in mode 2. One run of one march element (in one iteration) is a pass.

A ROM takes part in a pass exactly when its element is a signature element
and the iteration is below the ROM's own count. An SRAM type never takes part
in a signature element, except a transparent-capable type in transparent mode
(see "Transparent in-field test"). Otherwise an SRAM type takes part in a pass unless one
of these holds:

- the element's intra-word class excludes the type's organization (class 1
  excludes sub-array types, class 2 excludes interleaved and sub-array types,
  class 0 excludes none), or with class invert set, the class does not exclude
  it;
- some op of the element has the byte-mask flag and the type has no write
  mask;
- the pass is in iteration i and i is not below the memory's own count.

In a pass it takes part in, a memory of depth N visits its N addresses in the
element's walk order. At each address it runs the element's ops in order, and
an op with the hammer flag runs max(1, hammer count) times in a row. A memory
that does not take part does nothing during the pass. A retention delay
element issues nothing for its delay, on every memory of the batch. Retention
delays are counted once per iteration when inside a loop.

A memory is launched only when its type takes part in at least one march
element of the program by the rules above, leaving out the iteration limit.
An enabled memory that takes part in no march element is never launched, its
TESTED stays 0, it does not count in the budget check, and it is not in any
session. A program of retention delays alone launches nothing, and START
then ends at once with DONE and PASS set and SESSIONS at 0.

In a signature element the ops are reads whatever their write bit and data
source, since the program check refuses a write there, and a ROM read expects
nothing. A ROM reads word a of its content at each address a of its walk, in
the same walk order, scrambling and timing as an SRAM read.

Address walk
~~~~~~~~~~~~

A type has depth N, column mux M and R = N / M rows. The walk is defined on
physical coordinates, row r and column select c, through a walk index k from
0 to N-1:

- fast column (walk 0): c = k mod M, r = k div M;
- fast row (walk 1): r = k mod R, c = k div R.

For step s = 0 to N-1 of an ascending pass, k = s without complement. With
complement, k = s/2 for even s and k = N-1-(s-1)/2 for odd s, so the walk
alternates an address with its mirror and an odd depth's middle address is
visited once. A descending pass visits the ascending sequence in reverse:
step s of a descending pass is step N-1-s of the ascending one. With N = 1,536
and complement, ascending is 0, 1535, 1, 1534, ..., 767, 768 and descending is
768, 767, 769, 766, ..., 1535, 0. Order "either" runs ascending.

The macro pins take the logical address a. The type's scramble relates it to
the physical coordinates:

- column select: c = a mod M, bit-reversed over log2 M bits where the type
  has column reverse;
- row: r = (a div M), with bit 0 inverted when bit 1 is set where the type has
  row twist (rows 2 and 3 swap, 6 and 7 swap, and so on).

Both steps are their own inverse, so the collar walks (r, c) and drives the
address a that maps to it.

Data backgrounds
~~~~~~~~~~~~~~~~

A background is a pattern of B bits that may depend on the physical row r and
the physical column of each bit. Data bit i of the word at column select c
lies in physical column ``p = i*M + c``, or ``i*M + (M-1-c)`` for odd i where
the type has odd mirror. For the pattern with index j of a set, bit i is:

.. list-table:: Background sets
   :header-rows: 1

   * - set
     - indices
     - bit i
   * - 0 solid
     - any
     - 0
   * - 1 checkerboard
     - any
     - (r + p) mod 2
   * - 2 row stripe
     - any
     - r mod 2
   * - 3 column stripe
     - any
     - p mod 2
   * - 4 uCFst
     - 0 to ceil(log2 B)
     - 0 for j = 0, else bit j-1 of i
   * - 5 rCFst
     - 0 to 1
     - 0 for j = 0, else i mod 2
   * - 6 crCFst
     - 0 to 3
     - j = 0: 0; j = 1: (i mod 3 = 2); j = 2: (i mod 3 = 0); j = 3: (i mod 3
       not 1)
   * - 7 cCFst
     - 0 to B
     - 0 for j = 0, else (i = j-1)
   * - 8 uCFdst levels
     - 0 to ceil(log2 B)
     - 0 for j = 0, else bit j-1 of i
   * - 9 crCFdst
     - 0 to 3
     - j = 0: 0; j = 1: (i mod 3 = 2); j = 2: (i mod 3 = 1); j = 3: (i mod 3
       not 0)

An index beyond a set's range gives the all-zero pattern. With the element's
index j for the pass (the fixed index; the iteration plus the index in loop
mode, taken in full, so a sum past 1,023 is beyond every set's range; the memory's own count minus 1 in last-level mode), the data sources
are: D the pattern j, not D its inverse, P the pattern j-1 (pattern 0 when
j = 0), not P its inverse. Together with the inverse of each pattern, sets 4
to 7 are the documents' 2(log2 B+1), 4, 8 and 2B+2 backgrounds (Converting
March Tests for Bit-Oriented Memories into Tests for Word-Oriented Memories,
Section 3).

Sets 8 and 9 hold the level patterns of the two disturb-coupling sequences of
the same document (Section 4). Level k of the uCFdst sequence (k = 0 to
ceil(log2 B)-1) works on the bit pairs whose indices first differ in bit k,
with the pattern P = bit k of i, written as P, not P, P after the solid level.
Set 8 gives that pattern at index k+1, so its patterns are those of set 4 and
it has a number of its own only so that a program names the faults it targets.
Set 9 gives the three period-3 patterns of the crCFdst sequence in the
document's order (0010, 0100, 0110 at B = 4). With index 0 the all-zero
solid level, the uCFdst sequence has 3+3 ceil(log2 B) backgrounds and the
crCFdst sequence 12. For B = 4:

.. list-table:: Sets 8 and 9 at B = 4 (bit 0 first)
   :header-rows: 1

   * - set
     - j = 0
     - j = 1
     - j = 2
     - j = 3
   * - 8
     - 0000
     - 0101
     - 0011
     - 0000 (beyond range)
   * - 9
     - 0000
     - 0010
     - 0100
     - 0110

Sets 4 to 9 depend on the data bit index i only, never on the row, the column
select or the odd mirror. The restricted sets (5, 6 and 9) treat bits i and
i+1 as neighbours, which holds on adjacent types, and only adjacent types run
restricted elements in the built-in programs.

Operations at the pins
~~~~~~~~~~~~~~~~~~~~~~

A write drives ``wr_en`` with ``wr_addr`` = a, ``wr_data`` = its source data
(bits above B are 0) and ``wr_mask`` = every byte enabled, or for an op with
the byte-mask flag, byte j enabled when bit (j mod 4) of the mask pattern is
set. A read drives ``rd_en`` with ``rd_addr`` = a and expects its source data,
or for an op with the byte-mask flag, the source data in enabled bytes and its
inverse in the others. A read fails when the B data bits returned differ from
the expected data in any bit.

Within one pass a memory's ops are issued on consecutive cycles, one per
cycle, unless its context holds. Between passes the only gaps are retention
delays and holds.

Paired reads
~~~~~~~~~~~~

An element with a pair field other than 0 is a paired element. In a pass of a
paired element on a two-port type, every write op (every hammer repeat of it
included) is issued together with a read on the read port in the same cycle,
the paired read. Its address is the neighbour of the written cell at the
element's relation, in physical coordinates: for the written cell at row r and
column select c, the neighbour is (r, c + 1), (r, c - 1), (r + 1, c) or
(r - 1, c) for pair 1 to 4, mapped to its logical address through the type's
scramble. Where the neighbour does not exist (c + 1 = M, c = 0, r + 1 = R or
r = 0 for the four relations), the write is issued alone. Read ops are
unchanged. A single-port type and a ROM run a paired element as if its pair
field were 0. A paired read costs no cycle, so the op stream's timing and
the scheduler's cycle counts do not depend on the pair field.

A paired read expects the background of the pass at the neighbour's physical
row and column under the element's pair source, with every byte kept. The
neighbour is not written while the ops of the written address run, so one
source serves the whole element when it follows this rule: a neighbour that
the walk has not reached yet still holds the value from before the element,
and one it has passed holds the element's last written value. Under up order
the + 1 relations are not yet reached and the - 1 relations are passed, and
under down order the other way round, in both walks. For example, in
⇑(rD, w¬D) after ⇕(wD), a paired read at column + 1 expects D and one at
column - 1 expects ¬D.

A failing paired read is a failing read like any other (see "Results" and
"Diagnosis records"). In a memory's op stream a paired read directly follows
the write it is paired with.

Results
~~~~~~~

Each memory keeps, from START on: TESTED (it was launched and took its
macro, see "Request and grant"), FAIL (a read
failed in any of its passes), SESSION (the session number of its last batch),
PASSES (the number of times it was launched, saturating at 15), the
column-fail vector (bit i set when data bit i failed on any read), in
repair mode REPAIRED and UNREPAIRABLE, and in INFIELD mode GRANT_TIMEOUT
and GRANT_LOST (see "Request and grant"), and on a type with a code the four
ECC class counters (see "ECC-aware testing"). The session number counts launches
from 0 at START. RESULT_REPAIR_ROW and RESULT_REPAIR_COL show the memory's
repair register as it stood at the last RESULT_SEL fetch (all 0 for a type
without spares). STATUS.FAIL
and GROUP_FAIL are the OR over the memories of FAIL with REPAIRED clear.

A ROM has no column-fail vector. RESULT_COLFAIL shows its signature register
instead (bits above its width read 0). FAIL is set by the signature verdict
alone (see "ROM signatures"). In repair mode a ROM whose verdict is a fail is
UNREPAIRABLE, as any type without spares, and it is never re-tested. PASSES
counts its launches as for any memory.

ROM signatures
~~~~~~~~~~~~~~

Each ROM collar has a signature register S as wide as the ROM's word (W
bits). It is loaded with the seed, W ones, when the ROM is launched, and every
word d that a ROM read returns is compressed into it in read order:

.. code-block:: text

   S' = ((S << 1) mod 2^W)  XOR  (S[W-1] ? P : 0)  XOR  d

where P holds the polynomial's terms below x^W (for brom, bits 22, 2, 1
and 0). The whole word is compressed in one step, and every read of every
signature element of the launch goes into the same register. START sets S to
0 on every ROM. S is kept after the pass ends until the next START or launch,
and RESULT_COLFAIL shows it at the last RESULT_SEL fetch.

The built-in ROM program (select 10) reads every word twice, ascending and
then descending in fast-column order, so its signature is fixed by the ROM's
content and type. Each ROM instance of a build has its golden signature under
that program in the build's instance table (``rom_golden`` in
``cmb_cfg_pkg``). When a ROM's launch ends, after its last read has been
compressed, its verdict is taken only if PROG_SEL was 10 at START and the
launch was not aborted:

- S equal to the golden signature: FAIL stays 0;
- S different: FAIL is set, and in first-fail and full-log modes one
  signature record is logged.

Under any other program, or after an ABORT during the ROM's launch, a ROM
gives no verdict and no record, and the host compares RESULT_COLFAIL with its
own figure. A pass that holds for PAUSE, for a full log or for a queue
threshold compresses exactly the same words as one that does not.

An ABORT accepted while a ROM's launch has not ended drops the verdict: FAIL
stays 0 and no record is made, and S keeps the words compressed up to the
stop. For a launch whose last read was issued within 30 cycles of the cycle in
which the ABORT is accepted, either outcome may be seen: no verdict, or the
full verdict. A system reset
clears S and the verdict, and no record of the stopped pass is ever logged.

Repair passes
~~~~~~~~~~~~~

Every memory of a type with spares has a repair register and a redundancy
analysis (the RA). Whenever the memory is launched, its RA starts from the
repair register, counting every spare that is enabled or retired as used, and
takes each failing read of the run with its physical row. Once the last read
of the run has been compared, the RA gives its solution: the repair register
merged with new allocations and retirements. A run of the whole program on
one memory is that memory's repair pass, numbered from 1.

With REPAIR_MODE set, the end of pass p of a memory is handled as follows,
with m = max(MAX_PASSES, 1):

.. list-table:: End of a repair pass
   :header-rows: 1

   * - pass result
     - repair register
     - outcome
   * - no failing read
     - unchanged
     - done; REPAIRED sets when p > 1
   * - fails, RA reports unrepairable (no free spare covers them)
     - unchanged
     - done; UNREPAIRABLE sets
   * - fails, new allocations, p < m
     - takes the solution (soft repair)
     - the memory goes back on its group's pending list for pass p+1
   * - fails, new allocations, p = m
     - unchanged
     - done; UNREPAIRABLE sets
   * - fails, but the solution adds nothing to the register
     - unchanged
     - done; UNREPAIRABLE sets

So a memory is reported REPAIRED only after a re-test in which no read
failed, and it never takes more than m passes. The repair register holds
only spares that a re-test has checked or is about to check. A fail under a
live spare is a new fail, and the RA covers it by retiring that spare or by a
spare of the other kind (doc/ra.rst gives the allocation rules).

Each re-test is a fresh launch under the scheduler's usual rule. It runs in a
batch with a new session number, whenever its group has a free context and
the budget allows, independently of every other memory. So a memory that
needs repair does not wait for the other memories of the first round to end.
SESSIONS counts the re-test batches with the first ones. A memory's SESSION
and TESTED refer to its last launch, and its PASSES count goes up by one at
every launch. FAIL and the column-fail vector accumulate over all passes, so
they keep showing what the first pass found.

A memory whose FAIL is set counts as failing for STATUS.FAIL and GROUP_FAIL
until its REPAIRED sets. During a repair run STATUS.FAIL can therefore rise
after a first pass with fails and fall again after a clean re-test. At DONE,
STATUS.PASS is set when every memory either had no failing read or is
REPAIRED, and the test was not aborted. A memory marked UNREPAIRABLE, or one
whose re-test was cut short, keeps STATUS.PASS clear.

With REPAIR_MODE clear every memory runs once, the RA runs but nothing is
written into the repair register, REPAIRED and UNREPAIRABLE stay clear, and
PASSES reads 1 for a tested memory.

The repair register keeps its value from one START to the next, so a second
START in repair mode begins from the soft repairs of the first, and its
pass 1 on a memory already soft-repaired serves as that memory's re-test.
REPAIRED is only set for p > 1 of the same START, so such a memory reads
FAIL clear and REPAIRED clear when its pass 1 is clean.

Commands and resets during repair passes:

ABORT
   A pass that has not ended when ABORT is accepted is dropped. Its
   analysis writes nothing, its memory gets neither REPAIRED nor
   UNREPAIRABLE, and it is not put back on the pending list. Soft repairs of
   earlier passes stay in the repair register. Memories waiting on the
   pending list for a re-test are not launched, keep the flags of their last
   pass (neither REPAIRED nor UNREPAIRABLE), and keep their soft repair. For
   a pass whose end (its last op, or the end of a retention delay that ends
   the program) lies within 8 cycles of the cycle in which the ABORT is
   accepted, either outcome may be seen: dropped, or analysed and
   soft-repaired with the re-test not run.
PAUSE
   Running passes hold at their next op boundary, and the RA keeps its state,
   so a pass after RESUME is analysed as if it had not stopped. A pass that
   ends while the scheduler is pausing is analysed and its memory goes on the
   pending list, but no re-test launches before RESUME. An ABORT while paused
   acts as above.
System reset
   The run stops. The RA state, every pass count and every repair register
   are cleared, then the power-up repair load restores the fused spares.
   Soft repairs are lost.
TRST
   No effect on a repair run, which continues to DONE.

Scheduling
~~~~~~~~~~

The scheduler runs each enabled memory whose type takes part in the program
once (see "Element passes"), and in repair mode again for each re-test, in batches of memories of one group and one type, each batch on
a free context of its group, so that the sum of the weights of the running
batches never exceeds BUDGET. A memory's weight in this sum is its type's
weight, or its paired weight when its type is a two-port type that takes part
(leaving out the iteration limit) in at least one paired march element with
at least one write op among its first ``op count`` ops. The same charged
weight counts in the budget check at START. The rule that
picks batches is given in the scheduler chapter (doc/scheduler.rst). Every
memory's op stream is the same whatever the schedule.

Diagnosis records
-----------------

MODE.DIAG_MODE decides which failing reads make a record. A failing read is a
read whose B data bits differ from the expected data (see "Operations at the
pins"). Every hammer repeat of a read op is a read of its own.

.. list-table:: Diagnosis modes
   :header-rows: 1

   * - DIAG_MODE
     - records
   * - 0 go/no-go
     - none; only the results, STATUS.FAIL and GROUP_FAIL show fails
   * - 1 first fail
     - the first failing read of each memory in each session
   * - 2 full log
     - every failing read
   * - 3 reserved
     - none, as in go/no-go

A session is one launch of a batch (its number is RESULT_STATUS.SESSION), so a
memory that is launched again for a repair re-test can log a first fail again
in its new session. The mode is taken at launch and cannot change during a
test, because MODE is refused while busy. Nothing is lost or duplicated: every
failing read that the mode selects gives exactly one record, however many
fails a session has.

A record is 96 bits, read as three words:

.. list-table:: Record format
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 9:0
     - session of the launch that issued the read
   * - 0
     - 17:10
     - memory number
   * - 0
     - 30:18
     - logical address at the pins
   * - 0
     - 31
     - VALID, 1 in every record (a read of an empty log gives 0)
   * - 1
     - 5:0
     - element index in the program
   * - 1
     - 15:6
     - loop iteration (0 outside a loop)
   * - 1
     - 18:16
     - op index within the element (0 to 7), the same for every hammer repeat
   * - 1
     - 19
     - PAIRED, 1 for a paired read
   * - 2
     - 7:0
     - lowest failing bit
   * - 2
     - 15:8
     - highest failing bit
   * - 2
     - 19:16
     - failing bit count, saturating at 15

Bits not listed read 0. With MODE.ECC_LOG set, word 2 bits 19:0 of a read
record of a type with a code hold the codewords' syndromes and classes
instead (see "ECC-aware testing", "Records"). The record of a failing paired read carries the
neighbour's logical address and the op index of the write it was paired with.
The session is captured with the read when it is
issued, so a record still queued when its memory is launched again keeps the
session of the pass that saw it.

A signature record (a ROM's failing verdict) has element index 63, which no
program reaches, iteration 0, op index 0 and PAIRED 0, with the session of the ROM's
launch and its memory number. Its address and syndrome fields carry the low
32 bits of the signature difference D = S XOR golden (zero-extended where the
ROM is narrower than 32 bits): word 0 bits 30:18 hold D[12:0], and word 2
bits 18:0 hold D[31:13] (lowest failing bit D[20:13], highest failing bit
D[28:21], count D[31:29], and word 2 bit 19 is 0). A ROM's record is made
when its launch ends, so it follows every record of its session's SRAM reads
only in time, and its order against other memories' records is free as
usual.

Order
~~~~~

The records of one memory leave the log in the order of that memory's reads.
Records of different memories interleave in any order, also within one group
and one batch. A test therefore compares the exported log with the model per
memory, record by record.

Reading the log
~~~~~~~~~~~~~~~

The log holds 32 records and LOG_STATUS.COUNT gives the number held. The
head record changes only by an accepted LOG_POP, by an accepted START, or
when a record arrives in an empty log. A host takes one record like this:

1. Read LOG_DATA0. If VALID is clear the log is empty. Otherwise the read
   also copies the whole head record into the snapshot of the master that
   read it (APB and JTAG each have one), and the snapshot is live.
2. Read LOG_DATA1 and LOG_DATA2. They return words 1 and 2 of the same
   master's snapshot, so they always belong to the LOG_DATA0 word read
   before them, whatever the other master does in between.
3. Write LOG_POP with bit 0 set. If the master's snapshot is still live the
   head record is removed, the write completes normally and the record now
   belongs to this host. Otherwise the write is refused (APB ``pslverr``,
   JTAG ``JST_ERR``), nothing is removed and no ERROR bit sets. The host then
   drops the words it read, because the record was taken by the other master
   or cleared by START, and goes back to step 1.

A snapshot stays live until the next accepted LOG_POP by either master or
the next accepted START, so it always names the current head record. A pop by
one master therefore ends the snapshots of both. A LOG_DATA0 read of an empty
log leaves the master with no live snapshot and LOG_DATA1 and LOG_DATA2 read
0, so a LOG_POP written to an empty log is always refused. Reading LOG_DATA0
again renews the snapshot. Reads of LOG_STATUS and pops with bit 0 clear
change no snapshot. A system reset ends both snapshots and clears them to 0,
and a JTAG reset alone changes neither.

The register block serves one access at a time (see "Concurrent requests"),
so two hosts that drain the log at once see it as follows. Every record is
removed by exactly one accepted LOG_POP, and the host whose pop was accepted
has read that record whole. No record is torn, lost or taken twice. The order
in which the two hosts get records is free, and one host may see several of
its pops refused while the other takes records. For example, with records r0
and r1 in the log:

.. list-table::
   :header-rows: 1

   * - access
     - result
   * - APB reads LOG_DATA0
     - r0 word 0, APB snapshot r0
   * - JTAG reads LOG_DATA0, LOG_DATA1, LOG_DATA2
     - r0 words 0 to 2, JTAG snapshot r0
   * - JTAG writes LOG_POP
     - accepted, r0 removed, both snapshots end
   * - APB reads LOG_DATA1, LOG_DATA2
     - r0 words 1 and 2 from the APB snapshot
   * - APB writes LOG_POP
     - refused, r1 stays; APB drops r0
   * - APB reads LOG_DATA0, LOG_DATA1, LOG_DATA2 and writes LOG_POP
     - r1, accepted

A single host that reads the three words and pops for each record, as above,
sees every pop accepted. A pop has taken effect before the next access is
decoded. The JTAG access protocol runs every access exactly once (see "JTAG
access"), so back-to-back scans at full TCK rate neither lose nor repeat a
record.

LOG_STATUS.DRAINED is set when the log is empty, no record is queued anywhere
between the collars and the log, and no group has an op in flight or a
context that is running and not held. Here a context that counts a retention
delay under a hold counts as held, because it cannot issue an op before the
hold is released. While a test runs unheld DRAINED is therefore low.

Log full and CONTINUE
~~~~~~~~~~~~~~~~~~~~~

When the log's count reaches 32, STATUS.LOG_FULL sets in the next cycle, and
IRQ_STATUS.LOG_FULL rises with it. LOG_FULL holds every running context of
every group at its next op boundary, as PAUSE does. If LOG_FULL sets in
cycle F, no macro op of a held context reaches the pins after cycle F+4. No op
is dropped, split or repeated, and the ops already issued complete. Their fails, and all fails
still queued, wait in the collars' queues. The log keeps taking records
whenever the host pops one, so draining the log also drains the queues.

The host reads and pops records until LOG_STATUS.DRAINED is set, then writes
CONTINUE. LOG_FULL clears and the held contexts issue their next op, with the
memory contents as the held ops left them. A CONTINUE while DRAINED is low, or
while LOG_FULL is clear, has no effect: the engine stays held and the host
writes CONTINUE again later. LOG_FULL sets again (with a new IRQ_STATUS.LOG_FULL
event) each time the log fills after a CONTINUE. An accepted START empties the
log and every queue and clears LOG_FULL (IRQ_STATUS is left as it is). The
log reads empty from the next access on.

The scheduler keeps launching batches while LOG_FULL is set. A batch launched
then holds before its first op. Every memory's op stream is the same as in a
run without holds, so the fails, and the records, are too.

Log full with other events
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - PAUSE while LOG_FULL, or LOG_FULL while paused
     - The two holds are independent. PAUSED sets as usual once every group
       is held. RESUME drops only the pause (PAUSED clears, launches go on)
       and CONTINUE drops only LOG_FULL. Issue goes on when neither is left.
   * - ABORT while LOG_FULL
     - ABORT stops every context as usual, the hold does not delay it, and
       DONE and ABORTED set. LOG_FULL and the queued records stay until the
       host drains them and writes CONTINUE, or until the next START.
   * - LOG_FULL during a retention delay
     - The delay keeps counting and its context holds at the first op after
       it, until CONTINUE. The cells therefore keep their data for the delay
       plus the rest of the hold, as under PAUSE.
   * - LOG_FULL during a repair pass or at its re-test launch
     - The re-test batch launches and holds before its first op. Records of
       the earlier session still queued keep their session and leave before
       the new session's records of that memory.
   * - LOG_FULL when the last batch ends
     - DONE sets as usual. LOG_FULL and the records stay until drained and
       CONTINUE, or until the next START.
   * - system reset alone
     - The log, every queue and LOG_FULL clear, and IRQ_STATUS resets, like
       every other register. Records not yet read are lost.
   * - JTAG reset alone
     - No effect on the log, the snapshots, LOG_FULL or the hold. A LOG_POP
       already handed to the system side completes there once, and its answer
       is discarded, so the host reads LOG_STATUS again before going on. A test held by
       LOG_FULL stays held until CONTINUE from either master.

Repair registers and fuses
--------------------------

Every repairable memory (a type with at least one spare) has a repair register
that drives its repair port. At power-up the fuse controller reads the eFuse
array and merges every valid image into the repair registers. A test in
repair mode then adds soft repairs, and BURN appends what changed since the
fuses were last written as a new image.

Spares
~~~~~~

A repairable memory has the spare rows 0 to R-1 and the spare columns 0 to
C-1 of its type. Each spare has an enable bit, a retired bit and an address.
The address of a spare row is a physical row of ``ceil(log2 rows)`` bits, and
that of a spare column an IO of ``ceil(log2 B)`` bits:

.. list-table:: Address widths
   :header-rows: 1

   * - type
     - row address bits
     - IO address bits
   * - spad
     - 10
     - 8
   * - cache
     - 10
     - 6
   * - buf
     - 9
     - 7
   * - fifo
     - 9
     - 7
   * - ta
     - 4
     - 4
   * - tb
     - 5
     - 3
   * - tc
     - 4
     - 4

A retired spare is spent. The analysis never allocates it again, a load from
the fuses keeps it retired, and a burn records it, so a later insertion still
sees it as used. A merge into a repair register loads a spare whole (enable,
retired and address) when the merged value has its enable or retired bit set,
and leaves the spare unchanged otherwise.

Image format
~~~~~~~~~~~~

The array is 256 words of 32 bits. A word is read whole and programmed one
bit at a time, and an unprogrammed bit reads 0. An image of P payload words
takes P + 3 consecutive words starting at word a:

.. list-table:: Image words
   :header-rows: 1

   * - word
     - contents
   * - a
     - marker ``0xC3A5_5A3C``
   * - a + 1
     - [15:0] LENGTH, the payload length in bits; [31:16] the bitwise
       inverse of LENGTH
   * - a + 2 to a + 1 + P
     - payload, P = ceil(LENGTH / 32); payload bit k is bit k mod 32 of
       word a + 2 + k / 32; bits beyond LENGTH are written 0 and not checked
   * - a + 2 + P
     - check word

The check word is computed over words a to a + 1 + P in address order:
starting from ``c = 0xFFFF_FFFF``, each word w gives
``c = {c[30:0], c[31]} ^ w``, and the check word is the final c.

The payload lists the repairable memories in memory-number order. For each
there is one presence bit. When it is 0 nothing more follows for that memory.
When it is 1 an entry follows with one action per spare, spare rows 0 to R-1
first and then spare columns 0 to C-1. An action is two bits, written in this
order: LOAD, then RETIRE.

.. list-table:: Actions
   :header-rows: 1

   * - LOAD
     - RETIRE
     - action
     - followed by
     - merged into the spare
   * - 0
     - 0
     - keep
     - nothing
     - nothing (the spare keeps its value)
   * - 1
     - 0
     - load
     - the address, least significant bit first, at the spare's width
     - enable 1, retired 0, the address
   * - 0
     - 1
     - retire
     - nothing
     - enable 0, retired 1, address 0
   * - 1
     - 1
     - reserved
     - \-
     - the image is invalid

For example, on ``tb_one`` an image that loads spare row 1 of memory 1 (tb)
with row 19 has the payload bits 0 (memory 0 absent), 1 (memory 1 present),
0 0 (row 0 keep), 1 0 then 1 1 0 0 1 (row 1 load 19), 0 0 (column 0 keep)
and 0 (memory 2 absent). LENGTH is 14, and the image is the four words
``0xC3A5_5A3C``, ``0xFFF1_000E``, ``0x0000_04D2`` and ``0x0E88_93C3``.

Power-up load
~~~~~~~~~~~~~

After every system reset the repair registers are cleared and the controller
searches the array for markers from word 0 upwards. At a word a that holds the
marker it decodes the image at a. The image is valid when all of these hold:

- the header's upper half is the inverse of LENGTH;
- its check word lies in the array (a + 2 + P is at most 255);
- the payload, read entry by entry, ends exactly at bit LENGTH, so no entry
  needs a bit beyond LENGTH and no bit below LENGTH is left over;
- no action is reserved;
- the check word matches.

A valid image is merged into the repair registers, spare by spare as the
actions say, and the search goes on at word a + 3 + P. An invalid image
changes nothing. It is counted in FUSE_STATUS.BAD_IMAGES, sets ERROR.IMAGE_ERR,
and the search goes on at word a + 1, never at an end taken from a length that
could not be trusted. The search ends after word 255. Images are merged in
address order, so for every spare the last valid image that loads or retires
it decides its value. Then ``repair_ready`` rises and STATUS.FUSE_BUSY clears.

The load also finds the next free word: the larger of the word after the
highest word holding a programmed bit and the word after the end of the last
valid image (0 for an empty array). It is shown in FUSE_STATUS.NEXT_WORD.

BURN
~~~~

BURN appends one image that makes a later power-up load give every repair
register its present value. It runs in the background while STATUS.FUSE_BUSY
is set, and FUSE_STATUS.BURN_RESULT gives the outcome when it clears.

#. The repair registers are captured. The array is searched and decoded as at
   power-up (without changing the repair registers, the counts or ERROR),
   which gives the fused value of each spare (what a load into cleared
   registers would give) and the next free word a.
#. Each spare gets an action from its present value V and its fused value F:
   retire when V is retired and F is not; load with V's address when V is
   enabled and not retired, unless F is enabled, not retired and at the same
   address; keep in every other case. A memory is present in the image when
   any of its spares has an action other than keep. Note that a burn cannot
   clear a fused spare: a spare that is neither enabled nor retired in V gets
   keep.
#. When no memory is present, the burn ends with NOTHING and programs
   nothing. When the image's P + 3 words do not fit (a + P + 3 above 256),
   it ends with NO_ROOM, programs nothing and sets ERROR.BURN_ERR.
#. The image is written at word a, word by word in address order. For each
   word every bit that is 1 gets one program pulse, in ascending bit order,
   and then the word is read back. A word that reads back different from its
   intended value stops the burn: no further word is programmed.
#. The array is searched and decoded again as at power-up. The burn ends with
   GOOD when that search finds a valid image at word a and every word read
   back as intended. Otherwise it ends with VERIFY when a word read back
   wrong, or NOT_FOUND, and sets ERROR.BURN_ERR. FUSE_STATUS.NEXT_WORD is
   updated from this search.

NOT_FOUND means the words were written as intended but the search stepped
over them. This happens when an invalid image's check word is the blank
next free word, so that the new image's marker is written there and can
complete that image. The search then takes the old image as valid and goes
on after it, past the new marker, and so will every later load.

The repair registers keep their values through a burn. While a burn runs,
START and BURN are refused, ABORT, PAUSE, RESUME and CONTINUE have no effect
on it, and every other register works as usual.

Fuse registers
~~~~~~~~~~~~~~

STATUS.FUSE_BUSY is set from reset until the power-up load ends and while a
burn runs. The FUSE_STATUS fields are final when it clears.

.. list-table:: FUSE_STATUS fields
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 7:0
     - IMAGES
     - valid images merged by the last power-up load, saturating at 255
   * - 15:8
     - BAD_IMAGES
     - invalid images skipped by the last power-up load, saturating at 255
   * - 24:16
     - NEXT_WORD
     - next free word (0 to 256) found by the last load or burn
   * - 27:25
     - BURN_RESULT
     - 0 none (no burn has ended since reset, or one is running), 1 GOOD,
       2 NOTHING, 3 NO_ROOM, 4 VERIFY, 5 NOT_FOUND

ERROR.BURN_ERR is set when a burn ends with NO_ROOM, VERIFY or NOT_FOUND, and
ERROR.IMAGE_ERR when the power-up load skips an invalid image. Like the other
ERROR bits they raise IRQ_STATUS.ERROR.

eFuse port
~~~~~~~~~~

The port is driven only during a load or a burn, and ``efuse_rd`` and
``efuse_pgm`` are low at all other times and never high together. Both are
low while ``rst_n`` is low, from the moment it falls (see Clocks and
resets).

- A read is a one-cycle ``efuse_rd`` strobe with ``efuse_addr``. The word is
  taken from ``efuse_rdata`` two cycles later.
- A program pulse holds ``efuse_pgm`` high for ``max(1, FUSE_PULSE)``
  consecutive cycles, with ``efuse_addr`` and ``efuse_bit`` set one cycle
  before the pulse and held until one cycle after it. At least one cycle with
  ``efuse_pgm`` low separates two pulses. A macro blows the bit only if the
  pulse was at least its required width long, so FUSE_PULSE must be set to
  that width before a burn.
- No bit of a word below the next free word that the burn found is ever
  programmed.

Resets
~~~~~~

A system reset during a load stops it and a new load starts after the reset.
A system reset during a burn ends the pulse in progress at the first rising
edge of ``clk`` with ``rst_n`` low, so that bit may or may not be blown, and
nothing more is programmed. The partly written image fails its check at the
next load, which counts it as a bad image and goes on with the images after
it. A later burn appends after its last programmed word. TRST and
Test-Logic-Reset do not touch the fuse controller, so a load or a burn goes
on to its end.

Array size
~~~~~~~~~~

An image with every spare loaded is the largest. Its payload has one
presence bit per repairable memory and, per spare, two action bits and the
address.

.. list-table:: Largest image per build
   :header-rows: 1

   * - build
     - repairable memories
     - spares
     - payload bits
     - image words
   * - chip
     - 128
     - 528
     - 5,776
     - 184 (5,888 of 8,192 bits)
   * - tb_mix
     - 4
     - 16
     - 109
     - 7
   * - tb_one
     - 3
     - 9
     - 58
     - 5

Transparent in-field test
-------------------------

In the field the memories hold live data. A transparent test runs a march
test on a memory without losing it: the content c of each word stands in for
the background that the original test would have written first, every write
is c XOR a pattern, and the program ends with every word back at c. The host
starts a run by a START write or from the period timer, and a four-phase
request and grant per memory lets the functional logic decide when a memory
is handed over.

Modes
~~~~~

MODE.TRANSPARENT runs the program transparently, as this chapter describes.
MODE.INFIELD adds the request and grant handshake at launch. The two bits are
independent, and the built-in transparent programs (selects 12 to 14) are
meant for runs with both. An accepted START is refused with ERROR.MODE_ERR
when any of these hold:

- REPAIR_MODE is set together with TRANSPARENT or INFIELD;
- PROG_SEL is 12, 13 or 14 and TRANSPARENT is clear;
- TRANSPARENT is set and an enabled memory is an SRAM whose type is not
  transparent-capable.

A mode error is reported at the same time as a program or budget error would
be, together with them when they also apply, and like them it raises
IRQ_STATUS.ERROR, clears BUSY and runs nothing. Soft repair is refused in
both modes because a spare row holds no content, and a re-test would need a
second handshake. A ROM runs its signature elements in any mode, because it
never writes.

Transparent-capable types
~~~~~~~~~~~~~~~~~~~~~~~~~

The transparent datapath costs about four words of flops per collar, so only
the types that need it carry it. Each transparent-capable type has a
signature polynomial of its own width from the maximal-length taps of Efficient
Shift Registers, LFSR Counters, and Long Pseudo-Random Sequence Generators
(Xilinx XAPP052), and a write gap G of its read latency plus one.

.. list-table:: Transparent-capable types
   :header-rows: 1

   * - type
     - width
     - polynomial
     - latency
     - G
   * - spad
     - 144
     - x^144 + x^143 + x^75 + x^74 + 1
     - 2
     - 3
   * - cache
     - 64
     - x^64 + x^63 + x^61 + x^60 + 1
     - 3
     - 4
   * - buf
     - 128
     - x^128 + x^126 + x^101 + x^99 + 1
     - 2
     - 3
   * - fifo
     - 72
     - x^72 + x^66 + x^25 + x^19 + 1
     - 1
     - 2
   * - lb
     - 39
     - x^39 + x^35 + 1
     - 1
     - 2
   * - tf
     - 16
     - x^16 + x^15 + x^13 + x^4 + 1
     - 1
     - 2
   * - tg
     - 8
     - x^8 + x^6 + x^5 + x^4 + 1
     - 2
     - 3
   * - th
     - 12
     - x^12 + x^6 + x^4 + x + 1
     - 3
     - 4
   * - ea
     - 26
     - x^26 + x^6 + x^2 + x + 1
     - 1
     - 2
   * - eb
     - 22
     - x^22 + x^21 + 1
     - 3
     - 4

Every other type, rf included, is not transparent-capable. Type lb carries
the datapath so that a transparent-capable collar, with its code, goes through
the layout build. Types tf, tg (a depth of 24, not a power of two) and th
(two-port) exist for tests, and ea and eb for the transparent tests of
ECC-aware testing.

Transparent programs
~~~~~~~~~~~~~~~~~~~~

A transparent program is a march test without its initializing write. Every
op works on the word's content c through a pattern x, the background that the
op's source names at the word's position (see "Data"), so an element that
would leave the background b in a memory leaves c XOR b in it instead. The
program's signature elements come first and give the predictions (see
"Predictions and element signatures"). The pattern that each word holds must
be known at every step, and the program must end with every word back at c.

The program check follows that pattern through the program. A pattern is
written (set, level, inverse). Set 8 counts as set 4, because their patterns
are the same, and the level is left out for sets 1 to 3, whose patterns do
not depend on it. Every pattern that is all zero for any width is the zero
pattern: set 0, level 0 of sets 4 to 9, and a fixed level beyond the range of
sets 5, 6 and 9 (above 1, 3 and 3). Solid D is the zero pattern, not
inverted. For an op of an element whose index for the pass is j (see "Data
backgrounds"), D names (set, j, 0), not D (set, j, 1), P (set, max(j - 1, 0),
0) and not P (set, max(j - 1, 0), 1). Sets 1 to 3 cannot be used in a
transparent program: every source on them names the set's pattern or its
inverse, so no element on such a set can open with a read of what the
elements before it left.

The check keeps one pattern for each organization (adjacent, interleaved and
sub-array), since the intra-word class decides which types take part in an
element. Class 0 lets all three take part, class 1 the adjacent and
interleaved ones, class 2 the adjacent ones, and class invert takes the
others instead. All three patterns start at solid D. A march element that is
not a signature element is checked against the kept pattern of each
organization that takes part in it: its first op must be a read of that
pattern. Afterwards, if the element has a write op, those organizations keep
the pattern of its last write op. Retention delays and signature elements
change nothing.

Inside a loop, an element in loop index mode with index o works at level
o + i in iteration i, so its D names level o + i and its P level o + i - 1.
The check compares such levels as written, with i left open, and adds three
rules for the loop:

- The first element of the body that an organization takes part in is
  checked with i = 0 (a P level then being max(o - 1, 0)), so it must read
  what the elements before the loop left.
- At the loop end, for each organization that takes part in the body, the
  first read of the first body element it takes part in must, in iteration
  i + 1, read what the body's last write for that organization leaves in
  iteration i. The body ⇕(rP, w¬D, r¬D, wD, rD) in loop mode leaves level
  o + i and reads level o + (i + 1) - 1 next, so it passes. The body
  ⇕(rD, w¬D, r¬D) leaves the inverse of level o + i and reads level
  o + i + 1 next, so it is refused.
- After the loop each organization keeps what the last iteration left. A
  memory runs its own count n of iterations, so this must not depend on the
  type. A loop-mode level then stands at o + n - 1 and is accepted only where
  it lies beyond the set's range for every width, which makes it the zero
  pattern: set 4 (or 8) under count mode 1 and set 7 under count mode 2, each
  with o plus the loop count at least 2, and sets 5, 6 and 9 under count mode
  0 with o plus the count minus 1 above their range. Under count mode 0 the
  level o + n - 1 is a fixed level and is kept as such. Any other loop-mode
  level after the loop refuses the program, and so does any pattern other
  than the zero pattern that a loop with count mode 1 or 2 leaves through a
  fixed level. An organization that takes part in the body without writing
  keeps its pattern.

With TRANSPARENT set, the program check refuses a program with PROG_ERR,
besides the rules of "Program check", when any of these hold for an element
before the first END:

- a march element with an op (among its first ``op count``) that has the
  byte-mask flag;
- a march element with complement set, a pair field other than 0, or index
  mode 2 (the loop's last level);
- a march element whose walk differs from the walk of the first march
  element of the program (signature elements included);
- a signature element with a loop mark, a background set other than 0, or
  an op whose source is not D;
- a signature element after a march element that is not a signature
  element;
- a march element that is not a signature element and whose order has no
  signature element of the same order earlier in the program, where either
  counts as up;
- a march element that is not a signature element and whose first op is not
  a read of the kept pattern of every organization that takes part in it;
- a loop end that breaks the loop rules above;
- the END element found while the kept pattern of any organization is not
  solid D.

So the pattern of every word is known at every step for every type, and the
content is back at c when the program ends. A loop count of mode 1 or 2 is at
least 1 on every type, since every width in the type table is 4 or more.
With TRANSPARENT clear none of these rules apply.

In transparent mode a signature element runs on the ROMs and on every
transparent-capable SRAM of the batch, and a march element that is not a
signature element runs on the SRAMs by the take-part rule of "Element
passes", its intra-word class included. ROMs compress their reads into their
signature register as in any mode, and give a verdict only under select 10.

Data
~~~~

In transparent mode an op's source gives a pattern x, the data that a run
without TRANSPARENT would write for that source at that word (see "Data
backgrounds"): D the pass's pattern j of the element's set, not D its
inverse, P the pattern j - 1 (pattern 0 when j = 0) and not P its inverse, at
the word's row and column select. On the solid background x is zero for D and
all ones (B bits) for not D. At each word of a pass the first op issued (op 0,
its first repeat where it has the hammer flag) is a read, called the first
read. It captures c = read data XOR x into the collar's capture register and
is not compared. Every later read at that word, hammer repeats of op 0
included, expects c XOR x for its own source and is compared exactly, with
the fail vector, column-fail accumulation, compressed syndrome, records and
the RA as in any test. A write drives c XOR x for its own source, with every
byte enabled.

One capture entry is enough. A word's c is last used by the expected data of
the word's last read, which is formed when that read returns, and the next
word's first read returns one cycle after that at the earliest.

Predictions and element signatures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A first read cannot be compared directly, because c is not known before it.
A transparent-capable collar has three signature registers as wide as the
word, updated with the rule of "ROM signatures" under the type's polynomial:
the prediction registers UP and DOWN, and the element signature E.

- A signature element pass loads the seed (W ones) into the prediction
  register of its order (either counts as up) at its start and compresses
  the c of every first read into it.
- A march element pass that is not a signature element loads the seed into
  E at its start, compresses the c of every first read into it, and after
  its last first read compares E with the prediction register of its order.
  A fault-free memory gives every element of one order the same first-read
  stream, its content, so E equals the prediction.

A mismatch sets FAIL (not the column-fail vector), and in first-fail and
full-log modes it makes one signature record, whatever other records the
memory made. The signature record carries the element index, iteration 0, op
index 0 and PAIRED 1 as its marker (no paired read exists in transparent
mode), the session of the launch, and the low 32 bits of the difference
D = E XOR prediction in the address and syndrome fields as a ROM's record
does: word 0 bits 30:18 hold D[12:0] and word 2 bits 18:0 hold D[31:13]. The
polynomials are primitive and as wide as the word, so an error confined to
one word always changes E. A signature record follows the records of the
element's own reads of that memory and precedes the records of its later
passes.

Write gap
~~~~~~~~~

A write needs its word's captured c, so in transparent mode a context leaves
exactly G idle cycles before the first issue of the first write op of an
element at each word, with G from the table of transparent-capable types.
Reads are not delayed, and there is no other gap: ops go out one per cycle,
and the barrier and the absence of bubbles between passes hold as in any
test. Under a hold the gap is at least G. A batch holds memories of one type,
so it has one G. A transparent pass of an element with a write op costs
``depth x (ops per word + G)`` cycles on its type, and the scheduler's START
pass counts each type at its own G. An ordinary (non-transparent) run has no
gap.

With G = L + 1 the write reaches the macro's input register one cycle after
the first read's data has been registered. For a cache word (L = 3) under
⇑(rD, w¬D, r¬D) the ops leave the context at cycles t (read), t + 5 (write)
and t + 6 (verify read), and the next word's first read at t + 7.

ABORT and restore
~~~~~~~~~~~~~~~~~

An ABORT in transparent mode leaves every memory's content as it was. From
the cycle in which the ABORT is accepted, no hold applies to the running
contexts (PAUSE, LOG_FULL and the queue thresholds), ABORT is no longer a
hold, and no failing read of a transparent run makes a record. FAIL, the
column-fail vector and the signature compares still work, so a memory that
fails at every word cannot stall the restore. For a failing read issued up to
16 cycles before the ABORT is accepted, either outcome may be seen: a record
or none.

Each memory holds, at every word, c XOR the pattern of the last write it made
there. We call the pattern of the last write op of the last pass with a write
that a memory completed its resting pattern (solid D before any such pass).
Each context of an SRAM batch then acts by where it stands:

- in a march element pass with a write op: it finishes the ops of the
  current step (every op and hammer repeat at that address, its gap
  included). Let p be the first step not reached. A memory that takes part in
  the pass then holds, at steps below p, the pattern P1 of the element's last
  write op in this pass (its level taken at the memory's own iteration), and
  at steps from p on its resting pattern P0, which the element's first read
  reads;
- in a pass without a write op, between passes or in a retention delay: it
  stops at the next op boundary, and every word of a memory holds its resting
  pattern;
- before its batch's first op: it stops at once, as in any test.

A memory that does not take part in the pass in which the ABORT came (its
class excludes it, or the iteration is at or past its own count) holds its
resting pattern at every word. A memory needs a restore when any of its words
holds a pattern other than solid D. A pattern counts as solid D for a memory
when it is zero at every word of that memory: set 0, level 0 of sets 4 to 9,
or a level beyond the set's range at the memory's own width. An inverted
pattern never does. The context then runs one restore pass:
in the element's order (either as up) when it stopped in a pass with a write,
otherwise in up order. At step s a memory that needs the restore reads the
word under the pattern it holds, waits G cycles and writes solid D, which
puts c back. A memory that needs no restore takes no part in the restore
pass, and when no memory of the batch needs one, the context stops at once.
A batch holds memories of one type, so its memories agree on whether they
take part in a pass, but each memory works out its own patterns.

The restore read is a first read. The restore pass compresses it into E and
compares E with the prediction of its order at the pass's end, so a mismatch
sets FAIL, with no record. ROM batches stop at once. When every context has
ended, BUSY clears and ABORTED and DONE set as for any ABORT. A memory
waiting for its grant drops its request and reports neither GRANT_TIMEOUT
nor GRANT_LOST.

Take select 14 on tg (B = 8, four iterations of its loop) aborted at step 10
of ⇕(rP, w¬D, r¬D, wD, rD) in iteration 2, where the pass's index is 3.
Steps 0 to 9 hold c XOR pattern 3 of set 4 and steps 10 to 23 hold c XOR
pattern 2 (what iteration 1 left), so the restore pass reads steps 0 to 9
under pattern 3 and the others under pattern 2, and writes c everywhere.

PAUSE and LOG_FULL outside an ABORT hold the memories in test under their
current patterns, as in any test. A system reset during a transparent run
leaves the content of the memories under test undefined, because the run
stops at once and nothing restores them. TRST does not stop a run.

Request and grant
~~~~~~~~~~~~~~~~~

Each memory m has a request output ``mem_req[m]`` and a grant input
``mem_grant[m]`` in a four-phase handshake with the functional logic. The
grant may rise only while the request is high, and may fall only after the
request has fallen. The collar samples the grant at rising edges of ``clk``.
In INFIELD mode, at each launch of a memory:

#. The collar waits until it samples the grant low, so a grant left high
   from an earlier handshake is never taken as a new one. The request rises
   in the cycle after that sample.
#. In the cycle after the collar samples the grant high with the request
   high, it takes the macro (``mem_test`` rises).
#. The context issues its batch's first op once every memory of the batch
   has taken its macro or has timed out.
#. A memory that has not sampled its grant high within GRANT_TIMEOUT cycles
   of the launch (0 counts as 1) times out. Its request falls in the next
   cycle, it takes part in nothing for the rest of the launch, and its
   results show GRANT_TIMEOUT set and TESTED clear. A batch in which every
   memory timed out ends without issuing an op. The deadline counts from the
   launch, the cycle in which the collar first samples the grant. With the
   grant low there, the request rises in the next cycle and, without a
   grant, falls after GRANT_TIMEOUT - 2 cycles. A grant sampled high at one
   of the first GRANT_TIMEOUT - 3 rising edges after the request rose is
   taken. With GRANT_TIMEOUT 2 or less the request never rises.
#. A grant sampled low while the request is high and the macro is taken is
   the functional side's protocol error. The memory reports GRANT_LOST and
   keeps the macro until its pass ends.
#. The request falls in the first cycle in which ``mem_test`` is low after
   the memory's last op has completed.

A memory that never takes its macro, because it timed out or an ABORT came
while it waited, keeps TESTED clear, while PASSES and SESSION count its launch
as for any memory, and a ROM's signature register holds the seed it was given
at the launch. An ABORT takes down the request of a memory that still waits
for its grant 4 cycles after the cycle in which the ABORT is accepted. A
memory whose deadline takes its request down before that has timed out, with
GRANT_TIMEOUT set and counted in GRANT_ERRS.

Each GRANT_TIMEOUT and each GRANT_LOST sets ERROR.GRANT_ERR, raises
IRQ_STATUS.ERROR, clears STATUS.PASS for the run and counts in GRANT_ERRS,
so the host need not fetch every result to see it. The run goes on. With
INFIELD clear the grant is ignored, the request stays low and the collar
takes the macro at launch as in any test. A system reset drops every request
at the first rising edge of ``clk`` with ``rst_n`` low.

Period timer
~~~~~~~~~~~~

PERIOD sets the timer in units of 65,536 cycles, and 0 stops it. A PERIOD
write restarts the count, and the timer expires every PERIOD x 65,536 cycles
after the cycle of the write, which is the cycle in which the register block
takes it (over APB, two cycles before the rising edge at which ``pready`` is
sampled high). An expiry starts a run exactly as an accepted
START write, with its checks and errors, when all of these hold in its cycle:
BUSY clear, FUSE_BUSY clear, IRQ_STATUS.DONE clear, STATUS.ERROR clear, the
log empty (LOG_STATUS.COUNT 0), and no CTRL command taking effect in the same
cycle. These are read as a STATUS or IRQ_STATUS read in that cycle would see
them, so an error event or DONE in the cycle of the expiry also makes it an
overrun. It then counts in TIMER_RUNS. Any other expiry starts nothing and
counts in TIMER_OVERRUNS. So a run never overwrites results that the host has
not taken, and the host re-arms the timer by clearing IRQ_STATUS.DONE (and
ERROR) after reading them.

Built-in transparent programs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Select 12 is transparent March C- with a verify read in two of its four
writing elements, so that transparent runs also make exact compares. A
verify read reads the aggressor of an inter-word coupling a second time in
its element, which undoes a read disturb that toggles its victim. Take a
victim that the walk reaches before its aggressor. The victim is read again
after the aggressor's reads in the first writing element, after those in the
second and third together, and after those in the fourth, and the fault is
seen when any of these three counts is odd. With verify reads in the two up
elements the counts are two, three and one. Verify reads in the first and
the last writing element would make them two, two and two.

Select 13 is transparent March LR, March LR without its initializing write. Select 14 is the transparent
form of the word-oriented March C- for uCFst (select 5): the elements of
select 12 followed by one loop over the uCFst set. All three begin with the
two signature elements, walk fast column with no complement and end with an
END element. Other fields are 0.

.. list-table:: Elements of selects 12 to 14
   :header-rows: 1

   * - select
     - element
     - order
     - ops
   * - 12 to 14
     - 0, 1
     - up, down
     - (rD), (rD), signature
   * - 12, 14
     - 2 to 6
     - up, up, down, down, either
     - (rD, w¬D, r¬D), (r¬D, wD, rD), (rD, w¬D), (r¬D, wD), (rD)
   * - 13
     - 2 to 6
     - down, up, up, up, either
     - (rD, w¬D), (r¬D, wD, rD, w¬D), (r¬D, wD), (rD, w¬D, r¬D, wD), (rD)
   * - 14
     - 7
     - either
     - (rP, w¬D, r¬D, wD, rD), set 4, index mode loop, index 1, class 1,
       loop begin and end, count mode 1, count 1

The loop of select 14 runs ceil(log2 B) + 1 iterations on a memory of width
B. Iteration i works at level i + 1: it reads the pattern that iteration
i - 1 left (the solid pattern in iteration 0), writes the inverse of pattern
i + 1 and then the pattern itself, each followed by a read. The last level,
ceil(log2 B) + 1, lies beyond the set's range and is the solid pattern, so
the memory ends at c. Sub-array types sit the loop out, as they sit out the
intra-word part of select 5.

Selects 12 and 14 cost 13 ops per word in elements 0 to 6 (2 in the signature
elements), select 13 costs 15, and each of them leaves four gaps of G per
word there. The loop of select 14 adds 5 ops and one gap per word and
iteration. A ROM takes 2 ops per word under each of them. Cycles per word on
the transparent-capable types:

.. list-table:: Ops, gaps and cycles per word
   :header-rows: 1

   * - type
     - B, G
     - select 12
     - select 13
     - select 14
   * - spad
     - 144, 3
     - 13 + 4 x 3 = 25
     - 15 + 4 x 3 = 27
     - 58 + 13 x 3 = 97
   * - cache
     - 64, 4
     - 13 + 4 x 4 = 29
     - 15 + 4 x 4 = 31
     - 48 + 11 x 4 = 92
   * - buf
     - 128, 3
     - 25
     - 27
     - 53 + 12 x 3 = 89
   * - fifo
     - 72, 2
     - 13 + 4 x 2 = 21
     - 15 + 4 x 2 = 23
     - 21 (sub-array)
   * - lb
     - 39, 2
     - 21
     - 23
     - 48 + 11 x 2 = 70
   * - tf
     - 16, 2
     - 21
     - 23
     - 38 + 9 x 2 = 56
   * - tg
     - 8, 3
     - 25
     - 27
     - 33 + 8 x 3 = 57
   * - th
     - 12, 4
     - 29
     - 31
     - 29 (sub-array)
   * - ea
     - 26, 2
     - 21
     - 23
     - 43 + 10 x 2 = 63
   * - eb
     - 22, 4
     - 29
     - 31
     - 43 + 10 x 4 = 83

The issue-efficiency target is measured against these sums.

ECC-aware testing
-----------------

Some arrays carry a SECDED code in the functional path, outside the macro.
The test still drives the raw array, check bits included, with its usual
backgrounds, so the coverage of every cell is the same as without a code.
For every failing read of a type with a code, the collar also works out what
the functional decoder would have made of the error, counts it by class and,
with MODE.ECC_LOG set, logs the code's syndrome and the class of each
codeword instead of the compressed syndrome.

Organization
~~~~~~~~~~~~

A type has no code, or E codewords of n bits with k data bits each
(``ecc_words``, ``ecc_n`` and ``ecc_k`` in the memory-type table). Codeword w
is logical bits w*n to w*n+n-1 of the word; its bits 0 to k-1 are data and
bits k to n-1 check bits. Bits above E*n belong to no codeword.

.. list-table:: ECC organizations
   :header-rows: 1

   * - type
     - width
     - codewords
     - code
     - check bits r
   * - spad
     - 144
     - 2
     - (72, 64)
     - 8
   * - fifo
     - 72
     - 1
     - (72, 64)
     - 8
   * - lb
     - 39
     - 1
     - (39, 32)
     - 7
   * - ea
     - 26
     - 2
     - (13, 8)
     - 5
   * - eb
     - 22
     - 1
     - (22, 16)
     - 6

Every other type, cache, buf and rf included, has no code. The code is
Hsiao's odd-weight-column SECDED code, with the parity-check matrix H of r =
n-k rows built as follows. A column is an r-bit value whose bit j is row j.
The column of check bit j (codeword bit k+j) is the unit column with only row
j set. The column of data bit i (0 to k-1) is the i-th value, counting from
0, of this list: every r-bit value with exactly three ones, in increasing
order, followed by every r-bit value with exactly five ones, in increasing
order. ``cmb_pkg::ecc_column`` computes it. Every column is nonzero, odd in
weight and distinct, so the code corrects one bit and detects two. The data
columns, in hexadecimal for data bits 0, 1, 2 and on, are:

.. list-table:: Data columns of H
   :header-rows: 1

   * - code
     - columns of data bits 0 to k-1
   * - (13, 8)
     - 07 0b 0d 0e 13 15 16 19
   * - (22, 16)
     - 07 0b 0d 0e 13 15 16 19 1a 1c 23 25 26 29 2a 2c
   * - (39, 32)
     - the 32 first of the (72, 64) list, 07 to 62
   * - (72, 64)
     - 07 0b 0d 0e 13 15 16 19 1a 1c 23 25 26 29 2a 2c 31 32 34 38 43 45
       46 49 4a 4c 51 52 54 58 61 62 64 68 70 83 85 86 89 8a 8c 91 92 94
       98 a1 a2 a4 a8 b0 c1 c2 c4 c8 d0 e0 1f 2f 37 3b 3d 3e 4f 57

Classification
~~~~~~~~~~~~~~

A compared read fails when its fail vector e = read data XOR expected data
is nonzero (see "Diagnosis records"). Since the code is linear, the
functional decoder's reaction to the stored word depends on e alone, not on
the data written. For each codeword w the collar takes e_w, the codeword's n
bits of e, and computes the syndrome s = H e_w (bit j of s is the XOR of the
bits of e_w whose column has row j set) and the weight of e_w (the number
of ones, 0, 1, 2, or 3 and more). The class of the codeword is:

.. list-table:: ECC classes
   :header-rows: 1

   * - weight of e_w
     - syndrome
     - class
     - code
   * - 0
     - 0
     - clean (the codeword did not fail)
     - 0
   * - 1
     - the column of the failing bit
     - CE, corrected
     - 1
   * - 2
     - even and nonzero
     - DUE, detected and not corrected
     - 2
   * - 3 or more
     - neither 0 nor a column of H
     - DUE
     - 2
   * - 3 or more
     - a column of H
     - miscorrected (the decoder flips a good bit and reports a correction)
     - 3
   * - 3 or more
     - 0
     - undetected (the decoder passes a wrong word)
     - 3

Miscorrected and undetected errors are the silent classes. They share class
code 3, and the syndrome tells them apart: it is nonzero for a miscorrected
codeword and 0 for an undetected one. A read that fails only outside its
codewords (bits above E*n) has every codeword clean. Every compared read is
classified: ordinary reads, paired reads, and the verify reads of a
transparent run. A lead read of a transparent run is not compared, so it has
no class, and the signature records of transparent element compares and of
ROMs carry no class either.

Records
~~~~~~~

MODE.ECC_LOG (bit 7) chooses the content of the syndrome field, record word 2
bits 19:0 (see "Diagnosis records"), in the read records of a type with a
code:

.. list-table:: Syndrome field with ECC_LOG set, types with a code
   :header-rows: 1

   * - word 2 bits
     - field
   * - 7:0
     - codeword 0: syndrome s, bit j of s in bit j, zero above r
   * - 9:8
     - codeword 0: class code
   * - 17:10
     - codeword 1: syndrome, as for codeword 0 (0 for a type with one codeword)
   * - 19:18
     - codeword 1: class code (0 for a type with one codeword)

So on spad, word 2 holds {class 1, s1, class 0, s0} with 8-bit syndromes;
on fifo and eb bits 19:10 are 0 and s0 has 8 and 6 significant bits; on ea
the two syndromes have 5 significant bits each (bits 7:5 and 17:15 are 0); on
lb s0 has 7. With ECC_LOG clear, and on every type without a code whatever
ECC_LOG says, the field holds the compressed syndrome (lowest failing bit,
highest failing bit, failing-bit count). Signature records keep their format
in both cases. ECC_LOG does not change which reads make a record, the order of
records or any other field.

Counters
~~~~~~~~

Each memory of a type with a code has four saturating counters of
ECC_COUNT_W = 16 bits: CE, DUE, MISCORRECTED and UNDETECTED. A failing
compared read adds one to the counter of each of its codewords' classes, so a
read counts once per failing codeword (a spad read with both codewords
correctable adds 2 to CE). A codeword of class 3 counts as MISCORRECTED when
its syndrome is nonzero and as UNDETECTED when it is 0. A counter stops at
65,535. The counters clear at START, count in every diagnosis mode, in every
pass of a repair run (the re-tests included) and in transparent runs, and do
not depend on ECC_LOG. After a transparent ABORT the compared reads that
still complete (those of the step being finished) count although they make
no record. The reads of the restore pass are first reads, which are never
compared, so they have no class and do not count. The
results window shows them in RESULT_ECC[0] and RESULT_ECC[1]; they read 0 on
a type without a code.

Repair
~~~~~~

Repair is unchanged: every failing read goes to the analyzer whatever its
class, and ECC_LOG changes no repair solution. A repair that left
single-bit fails to the code would need, for every word, the union of its
failing bits over the whole test, since two reads of one word can fail in
different bits that together exceed what the code corrects. The block keeps
no such per-word state, so that repair is not built.

Pipeline
~~~~~~~~

The classification sits after the fail vector (stage 5) in the collar's
compare pipeline. In a collar of a type with a code, stage 6 computes, next to
the compressed syndrome, the syndrome of each codeword (one XOR tree per
syndrome bit) and its weight saturating at 3 (one adder tree). Stage 7
compares each syndrome with every column of H (one compare against the
columns) and gives the class. The read result with its log tag moves to stage
7 with the classes, so such a collar pushes its fail queue and counts at
stage 7, one cycle later than a collar without a code, and its signature
record of a transparent element compare moves one cycle later with it. The
queue depth grows by one entry (doc/diag.rst), and the collar's ``busy``
covers stage 6 as well. The analyzer still takes the fail vector from stage
5, so repair timing does not change. Types without a code have none of these
stages or flops.

Internal formats
----------------

These formats pass between units inside the block. They are fixed here
because the collar behaviour above is produced from them.

Op word
~~~~~~~

Each context drives one op word per cycle to the collars of its batch.

.. list-table:: Op word (``op_word_t``)
   :header-rows: 1

   * - field
     - meaning
   * - valid
     - an op is issued this cycle
   * - first
     - first op of a pass; the collar starts the walk of the descriptor it
       received last
   * - lead
     - first issue at this address (op 0, its first repeat); in transparent
       mode the first read, which the collar captures
   * - last
     - last op at this address; the collar moves to the next address after it
   * - write
     - write (1) or read (0)
   * - src
     - data source
   * - mask
     - byte-mask flag
   * - op_index
     - op position within the element, for the log
   * - written
     - only on the read of a restore pass: the step lies below the stop step
       p of the aborted pass, so a collar that has written in that pass reads
       the word under the pass's last write pattern (P1), and under its
       resting pattern otherwise

Element descriptor
~~~~~~~~~~~~~~~~~~

Before every pass the context sends that pass's descriptor (``desc_t``) with
``desc_valid``, at least two cycles before the pass's first op and after the
previous pass's first op. It carries the element index, the iteration and
whether the element is in a loop, the order (either resolved to up), walk,
complement, background set, index mode and index, intra-word class and class
invert, loop count mode and count, whether any op has the byte-mask flag, the
mask pattern, the signature flag, the pair field and pair source, and the
restore flag, which marks the restore pass of a transparent ABORT. The restore
pass carries the fields of the last pass that issued, with its order resolved
as in "ABORT and restore", the signature flag clear and the restore flag set,
so every collar works out the same background set and index as in that pass.
A collar takes part in a restore pass exactly when its own ``restore_need``
is set, whatever the element's class and iteration. Otherwise the
take-part rule of "Element passes" is one function in ``cmb_pkg``
(``elem_takes_part``) that the collars, the contexts and the scheduler's pass
at START all call. The collar decides from it and its own type whether it
takes part, and which index is its last level. The context computes the same
to set the element barrier, the number of steps of the pass, which is the
largest depth among the collars that take part. A pass in which no collar
takes part costs no cycle.

Transparent and handshake signals
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The run's TRANSPARENT and INFIELD bits and GRANT_TIMEOUT go from the register
block to the scheduler on ``cmb_ctrl_if`` and from the scheduler to the groups
on ``cmb_launch_if`` (``transparent``, ``infield``, ``grant_timeout``), held
for the whole run like REPAIR_MODE. The group registers them once more and
gives them to its contexts and, on ``cmb_op_if``, to its collars. The other
new signals are these:

.. list-table::
   :header-rows: 1

   * - signal
     - interface, direction
     - meaning
   * - ``grant_expire``
     - ``cmb_op_if``, group to collar
     - the collar's context has reached its grant deadline; high from then
       until the context is done
   * - ``grant_wait``
     - ``cmb_op_if``, collar to group
     - launched in INFIELD mode, and neither holding the macro nor timed out;
       the context issues its first op when no collar of its batch waits
   * - ``grant_event``
     - ``cmb_op_if``, collar to group
     - one-cycle pulse for a GRANT_TIMEOUT or a GRANT_LOST
   * - ``grant_events``
     - ``cmb_launch_if``, group to scheduler
     - registered count of the group's grant events in one cycle
   * - ``grant_events``
     - ``cmb_ctrl_if``, scheduler to register block
     - registered sum of the groups' counts
   * - ``mode_err``
     - ``cmb_ctrl_if``, scheduler to register block
     - a START refused for its mode, in the cycle of ``prog_err``
   * - ``mem_req``, ``mem_grant``
     - collar ports
     - the memory's request and grant (see "Request and grant")
   * - ``restore_need``
     - ``cmb_op_if``, collar to group
     - register, high while some word of a transparent-capable collar holds
       a pattern other than solid D at its width (0 on other collars); the
       group registers it and each context ORs the flags of its batch to
       decide on the restore pass

``result_t`` gains ``grant_timeout`` and ``grant_lost``, which the results
window shows in RESULT_STATUS.

MODE.ECC_LOG goes from the register block to the central log as ``ecc_log``
on ``cmb_diag_if``, from the log to the groups on ``cmb_log_if`` and from each
group's collector to its collars on ``cmb_fail_if``, registered at each hop
exactly as ``diag_mode`` is. ``result_t`` gains ``ecc`` (``ecc_count_t``: the
CE, DUE, miscorrected and undetected counters), which the results window shows
in RESULT_ECC[0] and RESULT_ECC[1]; a ROM collar and a collar of a type
without a code drive it 0.

Fail queue, collector and log
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each collar keeps a queue of ``fail_entry_t`` (session, logical address,
element, iteration, op index, paired bit, syndrome) and offers its head on
``cmb_fail_if``: ``valid`` (at least one entry), ``more`` (at least two) and
``entry``. The collector answers with ``pop``, a register that takes the head
at the end of the cycle and is only high with ``valid``. ``threshold`` is a
register that is high while the queue holds more than two entries. The group
ORs the thresholds of the collars of each batch into the hold of the context
that runs the batch.

The group's collector adds the memory number and offers ``log_record_t`` to
the central log on ``cmb_log_if`` with ``valid``, ``more`` and ``record``. The
log answers with ``ready``, a register with the same meaning as ``pop``. The
log drives ``hold`` (STATUS.LOG_FULL) to every group, and each group reports
``pending`` while a record is queued in it, an op is in flight or a context is
running unheld. The queue depth and the latencies are derived in the
diagnosis chapter (doc/diag.rst).

Repair register and analysis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``repair_t`` holds, for every spare row and column, an enable, an address
(physical row or IO) and a retired bit. Each repairable collar has one
``cmb_repair_reg``, which drives the macro's repair port in both modes and is
written from two sources: the analysis at the end of a repair pass, and an
update from the repair chain. Each repairable collar also has one ``cmb_ra``,
which starts a pass from the repair register, takes one fail vector with its
physical row per cycle, and gives its solution once the pass has ended. The
analysis, its timing and the register's merge rule are given in the chapter
on redundancy analysis (doc/ra.rst).

The launch interface carries REPAIR_MODE, MAX_PASSES and ``golden``
(PROG_SEL was 10 at START) to the groups, and in
the cycle that a context reports done, ``retest`` marks the collars of its
batch that go back on the pending list for another pass. The group passes
REPAIR_MODE, MAX_PASSES and ABORT on to its collars through ``cmb_op_if``
(``repair_mode``, ``max_passes``, ``abort``, registered in the group), and each
collar answers with ``retest``, which is valid from the time its ``busy``
drops after a pass until its next launch. A collar keeps ``busy`` high from the
cycle in which ``test_en`` falls until its analysis has ended and any soft
repair is in the repair register, so the context's ``ctx_done`` always comes
after the soft repair.

The repair chain (``cmb_chain_if``) runs through the repairable collars of
each group in table order, and from group to group in group order.
