Unit microarchitecture
======================

.. toctree::
   :glob:
   :maxdepth: 1

   *
