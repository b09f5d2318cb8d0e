rdl_tlb
=======

``rdl_tlb`` translates the addresses of both pipes and checks them against the PMP entries. It holds a 32-entry fully associative DTLB, sends one page-table walk at a time, removes entries for SFENCE.VMA and checks each access part against the 16 PMP entries. The PMP registers themselves are kept in ``rdl_top_csr``, which hands their values to the unit. The rules seen at the ports of the block are given in the interface under Translation context, Physical memory protection, SFENCE.VMA and Page-table walker. This page describes how the unit meets them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``rdl_tlb``
     - lookup registers, PMP stage registers, unit ports
   * - ``rdl_tlb_entries``
     - the 32 entries, match for both pipes, fill, SFENCE.VMA removal, replacement
   * - ``rdl_tlb_perm``
     - permission check of one hit (two instances)
   * - ``rdl_tlb_pmp``
     - PMP check of one physical address (two instances)
   * - ``rdl_tlb_walk``
     - walk request, response capture, walk-busy level, discard after SFENCE.VMA
   * - ``rdl_tlb_pkg``
     - entry and PMP configuration types

The file list is ``rtl/tlb/rdl_tlb.f``. Assertions are in ``rtl/assert/rdl_tlb_checker.sv``, which binds itself to every ``rdl_tlb`` instance.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 38 8 10 44

   * - Signal
     - Dir
     - Stage
     - Meaning
   * - ``agu_tlb_lookup_valid_ag_i[p]``
     - in
     - AG
     - lookup of pipe p (fresh or replayed access, never a drain)
   * - ``agu_tlb_lookup_addr_ag_i[p]``
     - in
     - AG
     - VA bits 47:0
   * - ``agu_tlb_lookup_store_ag_i[p]``
     - in
     - AG
     - store-class access (store, SC, AMO)
   * - ``tlb_agu_paddr_tag_o[p]``
     - out
     - TAG
     - physical address of the lookup
   * - ``tlb_agu_fault_tag_o[p]``
     - out
     - TAG
     - page fault
   * - ``tlb_agu_miss_tag_o[p]``
     - out
     - TAG
     - DTLB miss, the access must wait for the walk
   * - ``tlb_agu_pmp_fault_data_o[p]``
     - out
     - DATA
     - access fault (PMP, PA width or walker access fault)
   * - ``tlb_lq_walk_busy_o``
     - out
     - none
     - a walk is in flight; an entry waiting with ``WAIT_WALK`` is released while it is low
   * - ``tlb_top_walk_req_valid_o``, ``tlb_top_walk_req_o``, ``top_tlb_walk_req_ready_i``
     - out, out, in
     - none
     - walk request to the top's request buffer
   * - ``top_tlb_walk_resp_valid_i``, ``top_tlb_walk_resp_i``
     - in
     - none
     - walk response from the top's input register
   * - ``sb_tlb_sfence_valid_i``, ``sb_tlb_sfence_i``
     - in
     - none
     - SFENCE.VMA request (``sfence_req_t``), one cycle per SFENCE.VMA
   * - ``tlb_sb_sfence_done_o``
     - out
     - none
     - one-cycle pulse in the cycle after the request
   * - ``csr_tlb_pmp_cfg_i``, ``csr_tlb_pmp_addr_i``
     - in
     - DATA
     - PMP configuration and addresses of the 16 entries
   * - ``top_tlb_xlate_ctx_i``
     - in
     - TAG, DATA
     - translation context

Lookup
------

The lookup address and kind are registered at the end of AG. In TAG every valid entry compares its VPN with VA[47:12] at its own page size (36 bits for 4 KB, 27 for 2 MB, 18 for 1 GB) and its ASID with the context's unless it is global. At most one entry matches, so the PPN, permission bits and page size of the hit are taken through an AND-OR mux. The PA is the entry's PPN above the page offset and the VA below it. When translation is off, the PA is VA[39:0] and the outputs show neither fault nor miss.

``rdl_tlb_perm`` turns the hit into the TAG outputs and the DATA access fault by the rules of the interface. A miss sets ``tlb_agu_miss_tag_o`` and leaves the fault output low. A page fault leaves the miss output low and raises no access fault in DATA. The PA, the store bit and the entry's access fault are registered at the end of TAG for the PMP check in DATA. ``tlb_agu_pmp_fault_data_o`` is only meaningful for an access that had neither fault nor miss in TAG, because the pipe ignores it otherwise.

Entries
-------

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - reset to 0
   * - vpn
     - 36
     - VA bits 47:12 of the walk that filled the entry
   * - asid
     - 16
     - ASID of the context when the response arrived
   * - global
     - 1
     - PTE bit G
   * - size
     - 2
     - 4 KB, 2 MB or 1 GB
   * - ppn
     - 28
     - PA bits 39:12; the bits below the page size are taken from the VA
   * - u, r, w, x, d
     - 5
     - PTE bits; r, w and x clear mark a page-fault entry
   * - access
     - 1
     - the access faults in DATA: walker access fault, or leaf PPN bits above PA bit 39

A response is entered as follows. A walker page fault, or a leaf with A clear, becomes a 4 KB page-fault entry with every permission bit clear. A walker access fault becomes a 4 KB entry with the access bit set and every permission bit clear, so it fails with an access fault. A leaf at level 3 becomes a 1 GB entry whose PPN bits 26:18 come from VA bits 38:30 of the walk. A leaf with PTE bits 53:38 not all zero is entered with its permissions and the access bit set, so its permission faults still rank first.

A fill first clears every entry that overlaps the new one for some ASID: the two pages overlap at the larger of the two sizes, and either is global or both carry the context's ASID. This keeps the match one-hot after a change of context and after a global leaf meets a non-global one.

The fill goes to the lowest-numbered invalid entry. When every entry is valid it goes to the entry named by a 5-bit round-robin pointer, which then advances by one. A fill therefore survives at least 31 later fills, so the accesses that waited on its walk always find it.

Walks
-----

``rdl_tlb_walk`` starts a walk when a lookup misses in TAG and no walk is busy. Pipe 0 has priority when both pipes miss. The request is registered and held until the top's buffer takes it, and ``tlb_lq_walk_busy_o`` stays high from the cycle after the miss until the cycle after the response. An access that misses while a walk is busy starts no walk and waits with ``WAIT_WALK``. Because the wait is a level, an access whose result reaches the LQ after the walk has already ended is released at once.

The response is written in the cycle it arrives, so a lookup in that cycle still misses and waits, and lookups from the next cycle see the entry. Busy falls in the same edge. The ASID written is that of the context in the response cycle.

SFENCE.VMA
----------

A request removes the matching entries at the end of its cycle, by the four rules of the interface, and ``tlb_sb_sfence_done_o`` pulses in the next cycle. When a walk is busy at the request, its response is dropped when it arrives. A fill in the request cycle is dropped as well. Busy still falls after the dropped response, and the waiting accesses look up again.

PMP
---

``rdl_tlb_pmp`` compares PA bits 39:3 with all 16 entries in parallel. A TOR entry compares with two 37-bit magnitude comparators (``pmpaddr`` bits 37:1 of its own and of the entry below). A NAPOT entry compares under a mask of its trailing ones, built by a prefix AND over ``pmpaddr``. Because the PMP registers change only between memory operations, both depend only on register values and sit off the pipe path. The lowest-numbered match is picked by a priority chain and its R, W and L bits decide. An NA4 write cannot reach the unit, because the CSR stores it as OFF.

Registers
---------

The DTLB entries, the lookup registers of both pipes, the PMP stage registers and the walk state are flip-flops. The PMP registers (96 configuration and 608 address bits) are counted in ``rdl_top_csr``. The figures from ``make synth`` are given in the flow page.

Checker
-------

``rdl_tlb_checker`` asserts that an untranslated lookup returns VA[39:0] with no fault or miss, that fault and miss are never high together, that the entries matching one lookup are one-hot, that a walk request is held unchanged until taken, that no second walk is sent while one is busy, that a response arrives only while a walk is outstanding, that a non-fault response carries a valid leaf, that busy falls only after a response, and that every SFENCE.VMA request is followed by exactly one done pulse in the next cycle.
