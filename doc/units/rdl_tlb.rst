rdl_tlb
=======

``rdl_tlb`` answers the TLB lookups of both address pipes. In this release it supports Bare mode only: it registers the lookup address from AG and returns its low 40 bits as the physical address in TAG. Translation and PMP are not built.

Operation
---------

When ``agu_tlb_lookup_valid_ag_i[p]`` is high in AG, ``tlb_agu_paddr_tag_o[p]`` holds ``agu_tlb_lookup_addr_ag_i[p][39:0]`` in the next cycle. The register keeps its value while no lookup arrives. The fault and miss outputs are always low, and no walk is requested.

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Port
     - Stage
     - Value in this release
   * - ``tlb_agu_paddr_tag_o``
     - TAG
     - lookup address [39:0], registered
   * - ``tlb_agu_fault_tag_o``
     - TAG
     - 0
   * - ``tlb_agu_miss_tag_o``
     - TAG
     - 0
   * - ``tlb_agu_pmp_fault_data_o``
     - DATA
     - 0, because the PMP registers read as zero
   * - ``tlb_top_walk_req_valid_o``
     - none
     - 0

Note that the pipes already act on a fault (page fault) and a miss (``WAIT_WALK``), and they check the canonical range of Sv39 and Sv48 addresses in AG, so these outputs can be driven once translation is added.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Register
     - Bits
     - Reset
   * - physical address, per pipe
     - 40
     - none, loaded on a valid lookup

The unit holds 80 flip-flops in this release, against a guide of 3,600 once the DTLB and PMP entries are built.

Checker
-------

``rdl_tlb_checker`` asserts that a lookup made without translation returns the low address bits one cycle later with no fault or miss, that fault and miss are never high together, that no PMP fault is raised, and that a walk request is held until it is taken.

Not built yet
-------------

The DTLB entries, the page-table walk, the Sv39 and Sv48 permission checks (including SUM and MXR) and the PMP entries and their checks are not built. In Sv39 and Sv48 the unit still returns the low VA bits as the physical address.
