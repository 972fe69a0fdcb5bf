Dubno-GSR
=========

.. toctree::
   :maxdepth: 2

   interface
   spec
   units
   timing
   verification_plan
   design_review
   known_issues
