yellowwood-mma
==============

.. toctree::
   :maxdepth: 2

   interface
   architecture
   numerics
   verification
   design_review
