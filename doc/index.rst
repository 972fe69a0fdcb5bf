Dubno-GSR
=========

Dubno-GSR renders 3D Gaussian splatting scenes into 16 x 16 pixel tiles. It
takes jobs through an AXI4-Lite register port and reads scenes and writes
images through one AXI4 512-bit memory port, on one clock of 480 MHz in
ASAP7.

.. toctree::
   :maxdepth: 2

   interface
   spec
   units
   timing
   verification_plan
   design_review
   known_issues
