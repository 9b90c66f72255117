Amidships-MCU
=============

Amidships-MCU is a deterministic RV32IMC core complex with instruction and
data TCMs, in which every instruction has a fixed cost that a reference model
predicts exactly. The interface specification says what is seen at the ports
and in the registers, and the timing page gives the cost rules. The other
pages describe the units to their designers and verifiers.

.. toctree::
   :maxdepth: 2

   interface
   timing
   microarchitecture
   tcm
   fetch
   backend
   execute
   lsu_csr
   fpu
   pmp
   irq
   stacking
   debug
   lockstep
   master
   slave
   layout
   verification
   formal
   testplan
   design_review
