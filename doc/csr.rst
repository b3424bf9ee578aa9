Registers and APB bridge
========================

``afa_csr`` is the APB slave of the adapter. It serves ``SESSION`` and ``STATUS`` in the ``pclk``
domain, passes every other access to the core domain through a four-phase request and
acknowledge handshake, holds the ``CSR`` window registers there and reaches the ten unit windows
over ``afa_reg_if``. This guide gives the rules you need to drive and check the unit beyond the
interface specification.

Accesses
--------

An access to ``SESSION`` or ``STATUS`` completes with no wait state. Any other access raises a
request that is synchronized into the core domain, served, and acknowledged back, so it takes a
few cycles of each clock plus the time the unit takes. Windows 11 to 15 and unused offsets read 0
and ignore writes.

``pstrb`` is honoured. The ``CSR`` window applies it byte by byte (a W1C write clears only the
enabled bytes). A partial write to a unit window is done as a read, a merge and a full write, and
a write with no strobe reaches no unit. Only all-ones writes are defined by the interface
specification.

The core side raises ``req`` on one window at a time and holds it until ``ack`` or for at most 256
core cycles. A unit that has not acknowledged by then ends the access with ``PSLVERR``. ``req``
falls in the cycle after ``ack``, so a unit must not treat ``req`` as a new request in the cycle
it acknowledges, and it must tolerate ``req`` falling before its ``ack``.

Resets
------

=========================  =====================================================================
Event                      Result
=========================  =====================================================================
access during core reset   ``PSLVERR`` with read data 0, except ``SESSION`` and ``STATUS``
core reset mid-access      the access ends with ``PSLVERR``, or with the answer already given
core reset ends            core registers at their reset values, ``SESSION`` + 1 in both domains
APB reset mid-access       the access is abandoned, the core drops it if it has not finished
APB reset alone            ``SESSION`` reads the session in use (``cfg.session``)
both resets overlap        ``SESSION`` restarts at 0 and the core leaves reset with session 1
first access after either  served normally
=========================  =====================================================================

The core side keeps its request synchronizer running through a core reset and answers every
request it sees in reset with an error, so the APB side needs no view of ``rst_n`` to stay in step.
An answer is never changed while its acknowledge is raised, because the APB side samples the read
data and the error two to three ``pclk`` edges after the acknowledge. If the core has already
answered when ``rst_n`` falls, the access therefore completes with that answer, and otherwise with
``PSLVERR`` and read data 0. ``afa_csr_check`` asserts the rule on every ``clk`` edge, in reset too.
After an APB reset the APB side waits 8 ``pclk`` cycles and for the core to be idle before it raises
a new request, so a request cut by the reset is finished or dropped first.

Session
-------

The core loads ``cfg.session`` with the synchronized ``SESSION`` plus one while ``rst_n`` is low.
The APB side adds one to ``SESSION`` when it sees ``rst_n`` rise, a software write in the same cycle
taking precedence. ``SESSION`` shows the increment one ``pclk`` cycle after
``STATUS.core_in_reset`` falls, so a read that follows one that found ``core_in_reset`` clear sees
it. Both therefore agree when a core reset lasts at least three ``pclk`` cycles and
``SESSION`` is not written as the reset ends. Release ``presetn`` before ``rst_n`` at power-on for
the same reason.

An APB reset alone must not change ``SESSION``. While ``presetn`` is low, ``SESSION`` is loaded
from ``cfg.session`` through a synchronizer that keeps running in the APB reset, so when
``presetn`` rises it reads the session in use and the next core reset moves to a number the peers
have not seen. ``cfg.session`` changes only during a core reset, and it is taken only after the
core has been seen out of reset for two ``pclk`` samples.

If the core is in reset when ``presetn`` rises, the APB side cannot tell the event from a power-on,
because the core's session is being recomputed from ``SESSION`` and neither domain holds a value
it can trust. ``SESSION`` is then cleared to 0, and the core leaves reset with session 1. The same
happens when a core reset starts and ends inside one APB reset. Hold ``presetn`` low for at least
four ``pclk`` cycles with ``pclk`` running, so the synchronizers have settled. If a peer may still
hold state of an earlier session, write ``SESSION`` with a number not used before you release
``rst_n``, as after a power-up.

Timing of the mode bits
-----------------------

The ``cfg`` fields are the register flops themselves, except ``running``, which is registered
once more. The quiet counter starts with the first cycle ``CONTROL.enable`` is set after a core
reset, and ``cfg.running`` rises ``QUIET_CYCLES`` + 2 cycles after ``cfg.enable``. Once the quiet
time has passed, clearing and setting ``enable`` again restarts traffic at once. ``inject.arm``
pulses for one cycle after each ``INJECT`` write with bit 4 set in an enabled byte 0. Unit events
are latched into ``IRQ_STATUS0`` and ``IRQ_STATUS1``, an event wins over a clear in the same
cycle, and ``irq`` is registered one cycle after the status.

Tests
-----

``dv/unit/csr`` drives the unit with the cocotbext-apb host, a core clock of 2,352 ps and a
``pclk`` of 10 ns unless a test sets another, and stands in for the ten units with answers after random delays.

=============================  ========================================================================
Test                           Checks
=============================  ========================================================================
test_registers                 reset values, random writes with strobes, ``cfg`` fields, unused offsets
test_unit_windows              every window, read-merge-write of partial writes, windows 11 to 15
test_unit_timeout              ``PSLVERR`` after 256 core cycles with the request held that long
test_interrupts                event latching, masks into ``irq``, W1C with strobes
test_inject                    one arm pulse per arming write, target and double-bit fields
test_running                   ``cfg.running`` 100 to 104 cycles after enable with ``QUIET_CYCLES`` = 100
test_core_reset                ``PSLVERR`` in and across a core reset, first access after it, session count
test_answer_under_core_reset   core reset 1 to 8 ``clk`` cycles after the acknowledge and before the APB
                               sample, at ``pclk`` periods of 1.7, 3.1, 4.7, 10 and 23 ns. The read returns
                               the served value or ``PSLVERR`` with 0, and the answer assertion holds
test_apb_reset                 APB reset in a slow write, first access after it, core state untouched
test_apb_reset_keeps_session   case ``credit_apb_reset_session``, written and wrapped sessions, and
                               resets that overlap
=============================  ========================================================================

Every test passes.
