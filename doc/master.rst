AXI4 master port
================

Loads and stores to peripheral space (0x4000_0000 to 0x7FFF_FFFF) leave the
hart through ``ams_axi_master``, a 32-bit AXI4 master that carries one access
at a time. The access travels down pipe 1 like any load or store, goes out
when it reaches WB, and holds the whole hart until its response comes back.
Nothing about it is speculative, so a peripheral never sees an access that
does not commit.

The port module sits in ``ams_top`` and runs on the system reset. The hart
side of the path lives in the load-store unit and in the back end.

Path of an access
-----------------

In EX the load-store unit decodes the address. A peripheral address that is
aligned to the access size raises ``ex_periph_o`` and makes no TCM request. A
misaligned one traps as misaligned in WB and never reaches the bus, because
the alignment check comes first. The back end marks the MEM entry as
peripheral and keeps the data privilege of the access beside it (``priv_m``,
which is ``mstatus.MPRV`` applied). Size, sign, byte address and store data
already travel in the stage registers.

In MEM the PMP checks the access like any other, with the data privilege. A
refused access carries a load or store access fault into WB and never reaches
the bus.

In WB the back end presents the access to the port (``periph_req_o``) when
the entry is valid, is peripheral, carries no exception and is not behind an
older instruction of its pair that traps. The port puts it on the bus in that
same cycle, ``w``. A store drives its data in the byte lanes of the aligned
32-bit word with the matching strobes, so a ``sh`` to 0x4000_0006 drives
``wdata[31:16]`` with ``wstrb`` 4'b1100.

The response is taken in cycle ``r`` (``rvalid`` with ``rready``, or
``bvalid`` with ``bready``) and registered in the port, and the hart is frozen
from ``w`` to ``r``. The access commits in ``r+1``, together with the older
instruction of its pair. A load's data is taken from its byte lanes, extended
by sign or zero and written to ``rd``. An instruction in EX that reads that
register gets the same value through the bypass in ``r+1``.

For example, with a bus that accepts the address at once and answers three
cycles later::

    cycle   w      w+1    w+2    w+3 = r  w+4
    arvalid 1      0      0      0        0
    rvalid  0      0      0      1        0
    hart    frozen frozen frozen frozen   lw commits, the rest moves on

The load costs four cycles more than a DTCM load.

The freeze
----------

The back end raises ``periph_stall_o`` while the access waits, and
``ams_core`` adds it to the slot freeze, so fetch, every stage register, the
scoreboard, the release count, the multiplier, the divider and the CSR file
hold exactly as in a slot cycle. ``mcycle`` counts on. Cycles ``w`` to
``r`` are therefore frozen cycles for the release rule, and a divide beside
the access finishes that much later. A TCM load or store in MEM behind the
access keeps its word in the load-store unit's held copy and writes nothing
until the access is known to have succeeded.

A slot cycle may fall in the wait or in the cycle after the response. The
port keeps ``rready`` and ``bready`` high regardless and holds the registered
response until WB takes it in the next unfrozen cycle, in which the access
commits.

An interrupt whose take falls in the wait is taken in the cycle in which the
access commits, after it, and so is a debug halt request. The interrupt is
taken there only if the controller still requests it in that cycle, so a
level source that drops during the wait is not taken. The back end keeps
the interrupt's slot hold low during the wait and raises it in that cycle, so
a slot due then moves behind the entry as usual. A slave write into ITCM
from the access's first WB cycle until it commits cannot flush WB, because the
access may already be on the bus. Its refetch waits for the commit cycle
instead and leaves from there as a WB redirect to the pc after that cycle's
last commit, so a younger partner that commits with the access does not run
twice. A trap, such as the access fault of an error response, an interrupt
take or a debug halt in the commit cycle replaces the refetch.

The response reaches the hart from the port's register, so ``rvalid`` and
``bvalid`` drive no stage enable and no fetch request in their own cycle.

Bus signals
-----------

Every access is a single beat. AW and W are presented in the same cycle and
each is held until its own handshake. The port moves to RESP at the edge that
completes the address phase, which for a store is the later of the AW and W
handshakes, and the response channel's ``ready`` is high only in RESP. A store
whose AW is accepted first therefore keeps ``bready`` low until the cycle
after its W handshake, which AXI allows, since the slave may not raise
``bvalid`` before that handshake either. Only the ready of the outstanding
access's own direction is raised, so ``rready`` stays low during a store,
``bready`` during a load, and both in IDLE, ADDR and HELD. A response that
arrives while its direction has nothing outstanding is thus never accepted
and is not reported.

=====================  ==========================================================
signal                 value
=====================  ==========================================================
``awid``, ``arid``     0
``awaddr``,            byte address of the access
``araddr``
``awlen``, ``arlen``   0
``awsize``,            0, 1 or 2 for a byte, half or word
``arsize``
``awburst``,           INCR
``arburst``
``awlock``,            0
``arlock``
``awcache``,           0
``arcache``
``awprot``,            bit 0 set when the data privilege is M, bits 2:1 zero
``arprot``
``wdata``, ``wstrb``   store data in its byte lanes, strobes of those lanes
``wlast``              1
``bid``, ``rid``,      not used
``rlast``
=====================  ==========================================================

Errors
------

A response of SLVERR or DECERR makes the access a precise load or store
access fault (``mcause`` 5 or 7) in ``r+1``, with ``mtval`` the address. The
older instruction of the pair commits, a load writes no register, and the
younger instructions are flushed, so a store behind the access never writes
its TCM. OKAY and EXOKAY both count as success, although EXOKAY cannot come
since ``lock`` is 0. If an interrupt is taken in ``r+1`` as well, it wins over
the fault as over any exception, the access does not commit and ``mepc``
points at it, so it goes out on the bus again after the handler returns.

Resets
------

The port runs on ``rst_ni`` and never on the hart's reset. A core reset first
raises ``hart_block``, and from then on the port starts no new access and
offers no response to the hart. A transfer already on the bus completes: its
valid stays high until the handshake, and its response is accepted and
dropped. If the hart is out of reset again and presents a new access before
that, the new access waits until the old transfer has finished, so there is
never more than one transfer outstanding. During the system reset every
valid and ready of the port is low.

Port module
-----------

``ams_axi_master`` has four states.

==========  ====================================================================
state       meaning
==========  ====================================================================
IDLE        no transfer. A valid access from WB is put on the bus at once and
            its payload is copied for the following cycles.
ADDR        the address (and for a store the data) waits for ``ready``
RESP        the response channel's ``ready`` is high
HELD        the response has been taken and waits for WB
==========  ====================================================================

The hart side is a request (``periph_req_t``), a response (``periph_rsp_t``,
valid in HELD, from the cycle after the handshake) and ``ack_i``, which WB raises in
the cycle it commits or traps the access. A flag marks a transfer that a
hart reset overtook, and its response never reaches the hart.

``ams_axi_master_checker`` is bound to the module in simulation. It asserts
that every valid is held until its handshake with a stable payload, that
bursts are single beats with AW and W presented together, that at most one
transfer is open on the bus, that no new request starts while a response is
open or held, that nothing is presented or accepted during reset, that no
request starts and no response is offered while the hart is blocked, and
that a response offered to the hart stays until it is taken.

Verification
------------

``make test-master`` runs ``dv/unit/master``. A stand-in for WB presents
random peripheral accesses of every size, direction and privilege, holds
each until it takes the response, and freezes at random so that responses
are held. A slave model holds each ready low for a random time, answers after
a random delay with OKAY, SLVERR or DECERR and random read data, and hart
resets fall at random, often in the middle of a transfer. The testbench
checks that every access goes out in the cycle it is presented to an idle
port, that the bus carries its exact payload until each handshake, that the
response is offered in its handshake cycle with the slave's data and error,
and that no response of an access overtaken by a hart reset reaches the
hart. It runs five seeds, one with long slave delays and one from a random
start state, and asks for enough reads, writes, errors, held responses,
dropped responses and blocked requests. The path through the pipeline is
checked by the peripheral programs of the top-level suite.
