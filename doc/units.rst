Units
=====

.. toctree::
   :maxdepth: 1
   :glob:

   units/*
