Ronda-LSU
=========

Ronda-LSU is the load-store unit and 32 KB L1 data cache of a four-wide out-of-order RV64GC core. These pages specify its ports and registers, describe its units, and explain how it is tested and implemented.

.. toctree::
   :maxdepth: 1

   interface
   microarchitecture
   units/rdl_agu
   units/rdl_lq
   units/rdl_sq
   units/rdl_sb
   units/rdl_dc
   units/rdl_mshr
   units/rdl_coh
   units/rdl_tlb
   units/rdl_mdp
   units/rdl_rchk
   verification
   kernels
   protocol_models
   flow
   design_review
