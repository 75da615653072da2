Nuthatch-NPU
============

.. toctree::
   :maxdepth: 2

   architecture
   interfaces
   descriptors
   registers
   faults
   integration
   model
   testplan
   testplan_units
   synthesis
   coverage
   mutants
   gls
   units/common
   units/regs
   units/fault
   units/cmdproc
   units/dma
   units/spad
   units/opseq
   units/array
   units/accum
   units/vector
   units/attn
   units/imptab
   units/topk
