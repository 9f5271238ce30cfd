Utica-DMA
=========

.. toctree::
   :maxdepth: 2

   architecture
   interfaces
   formats
   registers
   integration
   testplan
   formal
   coverage
   dv_faults
   mutants
   synthesis
   status
   units/common
   units/common_tests
   units/crc
   units/regs
   units/ctl
   units/fetch
   units/sched
   units/seq
   units/rd
   units/lbuf
   units/pack
   units/stream
   units/wr
   units/wr_align
   units/wr_align_tests
   units/cpl
