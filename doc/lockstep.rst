Delayed lockstep
================

With ``LOCKSTEP`` at 1 a second ``ams_core``, the checker hart, runs the same
program two cycles behind the main hart. It gets every input of the main hart
through a two-flop delay line, drives nothing, and its compared outputs are
checked against the main hart's outputs of two cycles earlier. A difference
sets a sticky error and a flag per group for the chip's safety controller.
The main hart keeps running either way, and nothing in its timing changes.

The delay lines, the compare and the self-test sit in ``ams_lockstep``
(``rtl/lockstep``). The rules seen at the ports, with the exact cycles, are in
*Interface*, section *Delayed lockstep*. This page explains how the unit meets
them.

=========================  ======================================================
module                     contents
=========================  ======================================================
``ams_lockstep``           the unit, with the ports that ``ams_top`` connects
``ams_lockstep_in_line``   input delay line, the checker hart's reset and block
``ams_lockstep_out_line``  output delay lines, the checker side's block and the
                           compare arm
``ams_lockstep_compare``   masks, XOR and OR per group, flags and error
``ams_lockstep_selftest``  test request, walk counters and the fail flag
``ams_lockstep_pkg``       ``core_in_t``, ``core_out_t`` by group, group widths
                           and offsets, and the compare mask
``ams_lockstep_checker``   bound assertions (``ams_lockstep_bind``)
=========================  ======================================================

What is compared
----------------

We compare the hart as ``ams_core`` draws it: fetch, the BTIC, the back end,
the CSRs, the PMP, the interrupt controller and debug. Its outputs fall into
eight groups, which are the eight bits of ``lockstep_groups_o``: the ITCM
fetch request, the ITCM data request, the DTCM request, the four ECC reports,
the peripheral request with its acknowledge, the debug outputs, the status
lines, and the two register-file write ports. The write ports are there so
that a wrong result is caught when it is written, not only when it reaches
memory. The commit trace is a simulation model and is not compared.

Everything the two harts share is outside the comparison. That is the TCM
arrays, both TCM arbiters with their initializers, scrubbers and captures,
the slave port, the master port, the reset control, the slot counter, the
interrupt synchronizers and the lockstep unit itself. A fault in one of these
reaches both harts alike, so the harts agree and nothing is flagged. The TCM
arrays have SECDED, and the checker hart repeats the check on its own delayed
copy of the read data. The synchronizers sit ahead of the split because two
synchronizers could resolve a changing line in different cycles.

Valid and handshake bits are compared in every cycle. A payload is compared
only while the main hart's registered valid for it is set, because payloads
without a valid are undefined. For example, the DTCM request's ``wdata`` is
compared only when its ``req`` and ``we`` are both high, and a write port's
``wdata`` only with that port's ``we``. The mask is taken from the main
side's compare register and applied to both sides, so an undefined payload,
X included, never reaches the XOR.

Flops and the four cycles
-------------------------

The checker hart sees every input of the main hart two cycles late, so its
outputs are two cycles late as well. The compare then lines them up with one
more flop on the main side. Both sides are registered before the XOR, so the
compare adds nothing to the end of either hart's output paths.

Take an output of the main hart that differs in cycle 100 from the checker
hart's output in cycle 102:

=====  =====================================================================
cycle  where the difference is
=====  =====================================================================
100    main hart output (``main_out_i``)
101    first main delay flop
102    second main delay flop, and checker hart output (``checker_out_i``)
103    main compare register and checker register, then mask, XOR and OR
104    group flag and ``lockstep_error_o``
=====  =====================================================================

The compare of cycle 103 is a mask (a few gates from the valids), an XOR and
an OR tree per group, registered. Its longest path runs through the 348-bit
OR of the ECC group into the self-test's fail flag, and after synthesis at
the slow corner it has 1.51 ns of slack on the 2.5 ns clock.

Resets
~~~~~~

The checker hart's reset is the hart reset from the reset control passed
through two flops, which ``rst_ni`` asynchronously sets to "in reset". A
system reset therefore holds both harts at once, and a core reset alone
reaches the checker hart two cycles late, exactly like its inputs. The two
harts stay in step through a core reset, and it does not touch the flags, the
error or a running self-test.

The main hart's outputs reach the unit already blocked by
``ams_hart_isolate`` (*Interface*, section *Core reset*). The checker hart's
block is ``hart_block_i`` passed through two flops beside its reset, so it
rises a cycle before the checker hart's reset asserts and falls with its
release. The checker hart's outputs enter their compare register unblocked.
The checker hart's reset clears that register to the blocked values (every
bit zero but ``havereset``), and while the block was high in the cycle before,
the compare takes the blocked values on the checker side instead of the
register. The compare therefore sees exactly what a block at the checker
hart's outputs would give, two cycles after the main hart's. The block sits
behind the register because a gate in front of it would lengthen the checker
hart's longest output paths, which end there. It also covers the cycle in
which the register's clear lands through an arc that no timing check covers.

The data flops of both delay lines have no reset. While ``rst_ni`` is low
they keep shifting and may hold anything. To avoid comparing such values,
three arm flops reset by ``rst_ni`` run beside the main side's three flops,
and until the arm reaches the compare register every bit is masked to zero
on both sides. The first compared sample is the main hart's output of the
cycle that begins with the release of the synchronized reset.

Flop count
~~~~~~~~~~

``core_in_t`` is 666 bits and ``core_out_t`` 741 bits.

=================================  ==================  =====
flops                              reset               count
=================================  ==================  =====
input delay line, 2 x 666          none                1,332
main output line, 3 x 741          none                2,223
checker output register, 741       checker hart reset    741
checker hart reset and block, 4    ``rst_ni``              4
checker side block, 1              ``rst_ni``              1
compare arm, 3                     ``rst_ni``              3
group flags and error              ``rst_ni``              9
test request and walk done         ``rst_ni``              2
walk counters, one per group       ``rst_ni``             51
test fail                          ``rst_ni``              1
total                                                  4,367
=================================  ==================  =====

Synthesis of ``ams_lockstep`` alone reports the same 4,367 registers, 812 of
them with a reset. The unit is meant to be laid out on its own, which has not
been done yet.

Self-test
---------

While ``lockstep_test_i`` is high, the registered request inverts one bit of
every group on the checker side after masking, and the inverted bit walks
through the group one position a cycle. Each group has its own position
counter that wraps at the group's width, so the fetch group (27 bits) goes
round about thirteen times while the ECC group (348 bits, ``W_max``) goes
round once. A test compare therefore finds every group different in a
fault-free unit, and it sets the flags and the error like any other compare.
This exercises every XOR input, every OR input and the whole path to
``lockstep_error_o``.

The safety controller follows this procedure:

#. hold ``lockstep_test_i`` high for at least ``W_max + 4`` = 352 cycles,
   then lower it;
#. two cycles after lowering it, expect ``lockstep_error_o`` high, all eight
   bits of ``lockstep_groups_o`` high and ``lockstep_test_fail_o`` low;
#. raise ``lockstep_clear_i`` for one cycle.

A test shorter than the walk fails even when every compare differed, so a
walker stuck after a few bits cannot pass. A test of 347 cycles ends with
``lockstep_test_fail_o`` high, and one of 348 cycles passes.

A genuine difference during a test is not told apart from the test's own.
It merges with the test's flags, or, when it lands on the inverted bit and
cancels it, makes the test fail. Either way the controller cannot tell from
the flags which hart is at fault, and should treat a failed test and an error
seen during a test alike.

After an error
--------------

Once the harts have differed their states are no longer the same, so they
will usually keep differing. The safety controller brings them back in step
with a core reset and then clears the error. The core reset restarts both
harts from the same state, the checker hart two cycles after the main hart.

The clear must come after the compares of samples from before the reset have
left the pipeline. For example, with ``hart_rst_ni`` low from cycle 200, the
main hart's output of cycle 199 is still compared in cycle 202 and can set a
flag in cycle 203. A clear high in cycle 203 or later leaves the flags empty,
and one in cycle 202 can be overridden by that last difference. Clearing
after the core reset has been released meets this when the core reset lasts
at least three cycles.

Verification
------------

``make test-lockstep`` runs the testbench in ``dv/unit/lockstep`` with the
bound checker on. A cycle model in the testbench, written from the interface
rules and with its own field-by-field group compare, predicts the flags, the
error, the fail flag, the checker hart's reset and its inputs in every cycle.
The main output stream is random, with X in some payloads whose valid is low,
and the checker stream is the main stream two cycles late with single-bit
differences laid on top, in valid and handshake bits and in payloads both
inside and outside their condition. The run adds clears, also at the edge
where a difference sets its flag, self-tests of full and short length,
differences during tests, core resets, and ``rst_ni`` at random phases with
and without a test request held through it. Most core resets come with the
block as the chip drives it, a cycle ahead of the hart reset. Blocks alone,
hart resets alone and the two at skewed offsets are mixed in, so that the
block and the register's clear each act on their own, and behind either the
checker stream is random or X. Directed parts check the error
low in ``t + 3`` and high in ``t + 4``, a clear at a new difference's edge,
the procedure above with a core reset at its start, in its middle and near
its end, the test lengths 347 and 348, and the edges of the block window
(a checker difference just before it and two cycles after it flagged, none
inside it, and a main difference inside it flagged unless its valid masks
it).

===========================================  =========================================
run                                          result
===========================================  =========================================
seeds 1 to 5, 60,000 random steps each       pass, about 115,000 cycles per seed
seed 11 from a random start state            pass
Verilator build, seeds 1 and 11              pass, all 55 line points of the unit's RTL
                                             reached
elaboration check of ``ams_lockstep``        pass
===========================================  =========================================

Each seed injects about 2,000 differences that the compare counts and 500
that it must ignore, runs about 60 full and 350 short tests, and has about
730 core resets with the block, 160 blocks alone, 125 hart resets alone, 155
at skewed offsets and 170 system resets. The block hides about 3,000
compares. The bench fails when it reaches less than its minimum of these.

The bench was checked against planted faults on a copy of the RTL: a
peripheral address masked always, the ECC reports' payloads masked always,
the arm one cycle early, no arm at all, a clear that wins over a new
difference, a fail flag that a new test does not clear, a short test that
passes, a walk that does not wrap, a main line of two flops and a checker
reset of one flop. Every one failed both the testbench's model and the bound
checker. Four more faults on the block, run against the testbench's model
alone, failed it too: a compare that takes the checker register whatever the
block, the block a cycle early, the block held a cycle too long, and a blocked
value without ``havereset``. The first shows only where the block acts
without the clear, which never happens in the chip.

The unit's proofs and their simulator forms are described in *Formal
proofs*, the top-level fault runs and self-test programs in *Verification*,
and the layout of the whole chip, with its gate-level run from X, in
*Layout*.
