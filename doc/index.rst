Cierzo-RDC
==========

Cierzo-RDC is the digital read channel of a nearline disk-drive SoC. It takes ADC samples from
the analog front end, recovers gain and timing, equalizes, detects and decodes each 4 KiB sector,
and returns corrected data to the disk controller. It also contains the matching write path.

.. toctree::
   :maxdepth: 1

   architecture
   interface
   registers
   units/control
   units/ram
   units/write_path
   units/modulation
   units/ldpc_code
   units/frontend
   units/equalizer
   units/fdts
   units/loops
   units/soft_detector
   units/format
   units/sector_manager
   units/ldpc_decoder
   units/read_output
   channel
   verification
   accuracy
   layout
   results
   design_review
   known_issues
