survey-probe specification
==========================

survey-probe is an on-chip assertion and trace instrument for one request/grant memory port,
the shared sample SRAM port of a mixed-signal chip. It watches the port, flags protocol and
read-after-write ordering faults in hardware, fires a trigger on a programmed sequence of
events, and keeps the cycles before and after the trigger in an SRAM ring that software reads
over the instrument's own request/grant slave port.

.. toctree::
   :maxdepth: 2

   overview
   protocols
   pipeline
   tap
   checkers
   sequencer
   shadow
   trace
   timebase
   registers
   errors
   interfaces
   targets
   verification
   formal
   common/index
   ddr3/index
   axi4/index
   xtrig/index
   tcomp/index
   snap/index
