Host access
===========

The host reaches the register block in two ways. The management core uses
APB4 on ``clk``, and a tester uses JTAG on ``tck``. Both end on the register
bus (``cmb_reg_if``), where the register block arbitrates between them. Three
modules sit on the way: ``cmb_tap`` (the IEEE 1149.1 TAP), ``cmb_jtag_bridge``
(the clock crossing from the TAP into ``clk``) and ``cmb_apb_slave``. The
synchronizer wrappers ``cmb_sync`` and ``cmb_reset_sync`` hold every
synchronizer flop of the design.

TAP
---

The TAP is the standard sixteen-state controller with a 4-bit instruction
register. Capture-IR loads 0b0001, and Test-Logic-Reset selects IDCODE. REGACC
(0x8) selects the 50-bit register-access scan, IDCODE (0x1) the 32-bit
identification register, and every other code selects the 1-bit bypass
register. Everything is clocked on the rising edge of ``tck`` except the TDO
stage: ``tdo`` and ``tdo_en`` are registered on the falling edge, so
``tdo_en`` is high from the falling edge in Shift-IR or Shift-DR to the
falling edge in the following Exit1 state.

IDCODE and REGACC share one shift register. IDCODE uses its low 32 bits, so
the register costs 50 flops and not 82.

REGACC scan
-----------

The host shifts 50 bits, least significant bit first. On the way in they
carry the command, and on the way out the answer of the access before.

.. list-table:: REGACC fields
   :header-rows: 1

   * - bits
     - shifted in, used at Update-DR
     - captured at Capture-DR
   * - 31:0
     - write data
     - read data
   * - 43:32
     - register byte address
     - address of the last access
   * - 47:44
     - ignored
     - 0
   * - 49:48
     - command (0 none, 1 read, 2 write, 3 none)
     - status (0 OK, 1 error, 2 pending, 3 not done)

A typical read takes two scans. The first one shifts in the read command and
captures whatever was there before. Its Update-DR hands the read to the
bridge. The second scan, often a poll with command 0, captures status OK and
the read data. If the second scan comes too early it captures pending, and
then the host simply repeats it.

The captured read data is that of the last access when it was a read that
completed, and 0 otherwise. The bridge clears it when it takes a new access,
so a write leaves 0 there.

The pending rule
~~~~~~~~~~~~~~~~

A scan that captured pending starts nothing at its Update-DR, even if the
bridge has become idle by then. The TAP records the captured status at
Capture-DR (``pending_captured``) and suppresses ``upd_valid`` at the
following Update-DR. Without this, a scan that the host is about to repeat
would also start its access, and the repeat would run it a second time.

Note that a scan which captures an error status and goes from Capture-DR to
Update-DR without shifting reads the captured status back as command 1, so it
starts a read of the last address. The host must shift all 50 bits.

Hiding answers after a TAP reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After TRST or Test-Logic-Reset, the capture must show not done, or pending
while the bridge still holds an access from before the reset. The bridge does
not see Test-Logic-Reset, so the TAP does this itself: ``answer_hidden`` is set
in Test-Logic-Reset and cleared when the TAP hands over the next read or
write. While it is set the capture shows status 3 (or 2 if the bridge reports
pending) with address and data 0.

TAP to bridge connection
------------------------

.. list-table:: TAP outputs to the bridge
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``upd_valid``
     - 1
     - high in Update-DR of a REGACC scan that did not capture pending; the
       bridge samples it on the next rising edge of ``tck``
   * - ``upd_cmd``
     - 2
     - command field, ``jtag_cmd_e``
   * - ``upd_addr``
     - 12
     - register byte address
   * - ``upd_wdata``
     - 32
     - write data

.. list-table:: Bridge outputs to the TAP
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``cap_status``
     - 2
     - ``jtag_status_e``; pending while the handshake is open
   * - ``cap_addr``
     - 12
     - address of the last access, 0 after a system reset
   * - ``cap_rdata``
     - 32
     - read data of the last access if it was a completed read, else 0

All six are TCK-domain signals. The TAP samples the bridge outputs on the
rising edge in Capture-DR.

Bridge handshake
----------------

The bridge uses a four-phase level handshake. The request fields cross
without synchronizers because they are held stable for the whole time the
request is high. The answer crosses the same way under the acknowledge.

1. At Update-DR with a read or write, the TCK side registers the write flag,
   address and data, and raises ``tck_req``. It never raises it while it still
   sees the acknowledge high.
2. The system side sees the request through a two-flop ``cmb_sync``
   (``req_seen``), copies the fields into its own registers and raises
   ``bus.req``.
3. The register block answers with a one-cycle ``bus.ack``. The system side
   drops ``bus.req`` in the next cycle, keeps ``bus.err`` and ``bus.rdata``,
   and raises ``sys_ack``.
4. The TCK side sees ``ack_seen``, stores the status and read data, and drops
   the request.
5. The system side sees the request low and drops ``sys_ack``.
6. The TCK side sees the acknowledge low, and the status stops reading pending.

JTAG writes always carry strobe 4'hF. The status reads pending from step 1
until step 6, so every capture in that time is pending.

A scan takes about 55 TCK cycles. With back-to-back scans at 50 MHz
(Update-DR, Select-DR, Capture-DR with no idle), the next capture comes two
TCK cycles after the update, which is always too early, so that scan captures
pending and is repeated. The one after it finds the answer unless the
register block takes more than about 400 ``clk`` cycles.

Resets
------

Each side sees the other's reset state through a synchronizer. The rule
behind all the cases is that an access runs on the register bus at most once,
and runs only if its request was raised after the system side last came out
of reset.

System reset
~~~~~~~~~~~~

The system side resets with ``rst_n``: ``bus.req`` and ``sys_ack`` go low,
and ``sys_blocked`` goes high. It stays high after the reset until the system
side has seen the request low once. While it is high, the system side starts
nothing, so a request that was already high before the reset can never run
after it.

The TCK side sees ``sys_blocked`` through ``cmb_sync`` as ``sys_reset_seen``.
While that is high, it holds the request low, ignores every update, and sets
the status to not done with address and data 0. Dropping the request is what
lets the system side release ``sys_blocked``, so the two sides cannot wait on
each other.

Because the indication is held until the request is seen low, a system reset
that finds a request open is always seen by the TCK side, however short it is
and even when TCK is stopped. The access is then reported as not done and is
never executed later. For example, with TCK stopped and the request high, a
reset pulse of a fraction of a cycle leaves ``sys_blocked`` high. When TCK
starts again, the first captures show pending or not done, the request falls,
and the next access runs normally.

A reset that finds no request open releases the indication after a few
``clk`` cycles. If TCK is stopped for that time, the TCK side never learns of
it and keeps showing the answer of its last access, which did complete. No
access is lost or repeated in that case.

JTAG reset
~~~~~~~~~~

TRST or Test-Logic-Reset resets the TAP, but the bridge keeps its handshake.
An access handed over before the reset completes on the register bus once,
and the TAP hides its answer as described above. Until the acknowledge is
back low, captures show pending and start nothing.

We keep the handshake through TRST on purpose. If TRST dropped the request
while the system side was still waiting for the register block, the
acknowledge would still be low, the TCK side would take that as idle and
could raise a new request, and the late acknowledge of the old access would
then be taken as the answer to the new one. The bridge therefore makes no use
of its ``trst_n`` port.

The TAP controller and its instruction register are reset by ``trst_n``
asynchronously and directly, with no release synchronizer, so the controller
follows TMS from the first rising edge of ``tck`` after ``trst_n`` rises. This
is the one reset-crossing exception in the design. It is safe because IEEE
1149.1 requires TMS to be held high while TRST is released, and
Test-Logic-Reset holds under TMS high, so a release close to a TCK edge cannot
move the controller to any other state. The TAP's scan flags
(``answer_hidden``, ``pending_captured``) reset synchronously while the
controller is in Test-Logic-Reset, which it always passes through on the first
edge after TRST. The shift registers have no reset, because every scan loads
them at Capture before they are used.

Power-up
~~~~~~~~

TCK may be stopped from power-on until well after the system reset, so the
TCK side can start from any state and never see ``sys_blocked``. Nothing it
shows depends on that state. The stored answer is kept as a done flag
(``result_done``), an error flag, the address and the read data. It has no
code for pending, which comes only from ``tck_req`` and ``ack_seen``. Whatever
the stored answer holds, the TAP hides it after its reset, and the first
access replaces it.

The handshake flops recover on their own once TCK runs. The acknowledge chain
flushes within two edges. A request that powers up high keeps the system side
blocked, as one left open over a system reset does, until the TCK side sees
``sys_reset_seen`` and drops it, with the status at not done. A request that
powers up low lets the system side leave its block a few ``clk`` cycles after
the reset. So the first REGACC capture after a power-up with TCK stopped shows
not done with address and data 0, and the first read or write runs.

APB slave
---------

An APB4 access phase starts one register access. The slave registers the
address, write flag, data and strobes, and holds ``bus.req`` until the
register block acknowledges. In the cycle after the acknowledge it drives
``pready`` with ``prdata`` and ``pslverr`` from registers, so a transfer has
at least two wait states. ``pstrb`` is passed on unchanged, and the register
block refuses a write with any strobe low. ``pprot`` is not used.

``pready`` is gated by the synchronized reset, so it drops as soon as the
reset asserts and stays low until the reset is released. A transfer held in
its access phase across a reset starts after the reset ends.

Synchronizers
-------------

.. list-table:: Synchronizer wrappers
   :header-rows: 1

   * - module
     - parameters
     - ports
     - behaviour
   * - ``cmb_sync``
     - ``WIDTH`` (1), ``STAGES`` (2), ``RESET_VALUE`` (0)
     - ``clk``, ``rst_n``, ``d[WIDTH]``, ``q[WIDTH]``
     - one chain of ``STAGES`` flops per bit, reset synchronously to
       ``RESET_VALUE``; for level signals only
   * - ``cmb_reset_sync``
     - none
     - ``clk``, ``rst_in_n``, ``rst_out_n``
     - asserts asynchronously, releases through two flops

The bridge uses three chains. The request chain into ``clk`` resets to 1, so
that after a system reset a low request is only reported once it has really
been sampled low. The acknowledge and reset-state chains into ``tck`` have no
reset, because the TCK domain has none that is synchronous to it. They flush
within two TCK edges, and while ``sys_reset_seen`` is high the request is
held low anyway.

Verification
------------

The unit testbench (``dv/unit/access``) connects the TAP, the bridge and the
APB slave to a register-block model that answers both masters one access at a
time with a random delay, refuses address 0xFFC and partial writes, and logs
every access it executes. The JTAG driver works at bit level on the pins at
50 MHz. The tests check each captured answer, and the number and order of
executed accesses per master, against expectations kept by the testbench. The
checkers in ``dv/checkers/cmb_access_checker.sv`` hold the concurrent
assertions: the APB rules, the register-bus handshake, both sides of the
four-phase handshake, pending only while that handshake is open, and one
register access per request or transfer.

.. list-table:: Tests (``dv/unit/access/tests.list``)
   :header-rows: 1

   * - test
     - what it covers
   * - ``idcode_bypass``
     - IDCODE after TMS reset and TRST, Capture-IR value, bypass on every
       unlisted code
   * - ``jtag_basic``
     - reads, writes, error responses, command 3, polling a slow answer
   * - ``apb_basic``
     - reads and writes with wait states, error responses, partial writes,
       system reset in an access phase and in the ``pready`` cycle
   * - ``sys_reset_waiting``, ``trst_waiting``, ``tlr_waiting``
     - each reset alone while an access waits for its answer
   * - ``sys_reset_answered``, ``trst_answered``, ``tlr_answered``
     - each reset alone while the answer is up and the request still high
   * - ``reset_tck_stopped``
     - system reset with TCK stopped and the request high, then TCK restarted
   * - ``first_cycle``
     - an access in the first cycle or TCK edge after each reset ends
   * - ``trst_shift_ir``
     - TRST with TCK stopped, then TMS 0, 1, 1, 0, 0 reaching Shift-IR
   * - ``back_to_back``
     - back-to-back scans at 50 MHz under APB load with slow answers
   * - ``tap_paths``
     - IR and DR scans through Pause and Exit2, back to Shift and on to
       Update, then the register accesses of ``jtag_basic`` the same way; a
       capture straight to Exit1 on both paths, and Update-IR straight into
       a DR scan
   * - ``random_mix``
     - random APB and JTAG traffic on three seeds
   * - ``powerup_tck_stopped``
     - power-up with TCK stopped through TRST and the system reset, then a
       TAP reset by TMS, a write, a read and polls

Every test runs in the four-state simulator and in Verilator from a random
initial state, and three more start the bridge, the TAP and the APB slave
from a random two-state state. ``powerup_tck_stopped`` runs only from a
random state: in the four-state simulator on four seeds with the bridge
random and one with the TAP random, and in Verilator on four seeds.

The same folder holds the register block's own testbench (``tb_regs``, the
``access_regs_*`` tests), which doc/regs.rst describes.
