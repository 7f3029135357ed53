Etna-RS documentation
=====================

.. toctree::
   :maxdepth: 2

   architecture
   formats
   registers
   units/index
   integration
   testplan
   known-issues
