rdl_tlb
=======

``rdl_tlb`` translates the addresses of the three pipes and checks them against the PMP entries. It holds a 32-entry fully associative DTLB, sends one page-table walk at a time and removes entries for SFENCE.VMA. The PMP registers are kept in ``rdl_top_csr``, which hands their values to the unit. The rules that the unit implements are given in :doc:`../interface` under Translation context, Physical memory protection, SFENCE.VMA and Page-table walker.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``rdl_tlb``
     - lookup and PMP stage registers, ports
   * - ``rdl_tlb_entries``
     - the 32 entries, match for each pipe, fill, SFENCE.VMA removal, replacement
   * - ``rdl_tlb_perm``
     - permission check of one entry for one pipe (96 instances)
   * - ``rdl_tlb_pmp``
     - PMP check of one PA (three instances)
   * - ``rdl_tlb_walk``
     - walk request, response capture, walk-busy level, discard after SFENCE.VMA
   * - ``rdl_tlb_pkg``
     - entry and PMP configuration types

The file list is ``rtl/tlb/rdl_tlb.f``, and ``rtl/assert/rdl_tlb_checker.sv`` binds itself to every instance.

Lookup
------

The lookup address and kind are registered at the end of AG together with the translation context, so TAG and DATA see the context of the AG cycle. In TAG every valid entry compares its VPN with VA[47:12] at its page size (36 bits for 4 KB, 27 for 2 MB, 18 for 1 GB) and its ASID unless it is global. Beside the compare each entry builds its PA[39:12] and its page and access fault bits for the pipe's access kind in its own ``rdl_tlb_perm``. At most one entry matches, so only an AND-OR mux follows the match on the TAG path. The entries are flip-flops rather than a register file, because the PA of a hit is needed in TAG.

When translation is off, and for a physical lookup (the replay of an access that was translated and passed PMP before it waited), the PA is the address bits 39:0 with no fault, no miss, no walk and no PMP check. A miss raises ``tlb_agu_miss_tag_o`` with the fault output low, and a page fault raises no access fault in DATA. The PA, the store bit and the entry's access fault are registered for the PMP check in DATA, and ``tlb_agu_pmp_fault_data_o`` matters only for an access without fault or miss in TAG. Pipe 2 never looks up a store, so it keeps no store bit and is checked as a load. ``agu_tlb_lookup_store_ag_i[2]`` is not read, and the checker asserts that it is never set with a valid lookup.

Entries
-------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - reset to 0
   * - vpn
     - 36
     - VA[47:12] of the walk that filled the entry
   * - asid
     - 16
     - ASID of the context of the walk
   * - global
     - 1
     - PTE bit G
   * - size
     - 2
     - 4 KB, 2 MB or 1 GB
   * - ppn
     - 28
     - PA[39:12], the bits below the page size taken from the VA
   * - u, r, w, x, d
     - 5
     - PTE bits. An entry with r, w and x clear is a page-fault entry.
   * - access
     - 1
     - the access faults in DATA: walker access fault, or leaf PPN bits above PA bit 39

A walker page fault or a leaf with A clear becomes a 4 KB page-fault entry with every permission clear. A walker access fault becomes a 4 KB entry with the access bit set and every permission clear. A level 3 leaf becomes a 1 GB entry whose PPN bits 26:18 come from VA[38:30] of the walk. A leaf with PTE bits 53:38 set keeps its permissions and gets the access bit, so its permission faults still rank first.

A fill first clears every entry that overlaps the new one for some ASID: the pages overlap at the larger size, and either is global or both carry the context's ASID. This keeps the match one-hot after a change of context and when a global leaf meets a non-global one. The fill goes to the lowest invalid entry, or when all are valid to the entry named by a 5-bit round-robin pointer, which then advances. A fill therefore survives at least 31 later fills, so the accesses that waited on its walk find it.

Walks and SFENCE.VMA
--------------------

A walk starts when a lookup misses in TAG and no walk is busy, from the lowest pipe that missed. The other pipes that missed wait with ``WAIT_WALK`` and look up again when it ends. The request is registered and held until the top's buffer takes it, and ``tlb_lq_walk_busy_o`` is high from the cycle after the miss until the cycle after the response. An access that misses during a walk waits with ``WAIT_WALK``, a level, so one that reaches its queue after the walk has ended is released at once. The response is written in the cycle it arrives, so a lookup in that cycle misses and waits, and busy falls on the same edge. The walk keeps the mode and ASID of the miss that started it, the entry takes that ASID, and the response is dropped when the context has changed by then.

An SFENCE.VMA request removes the matching entries at the end of its cycle, and ``tlb_sb_sfence_done_o`` pulses in the next. A walk busy at the request has its response dropped, a fill in the request cycle is dropped too, and busy still falls after the dropped response.

PMP
---

``rdl_tlb_pmp`` compares PA[39:3] with all 16 entries in parallel. A TOR entry uses two 37-bit magnitude comparators on ``pmpaddr`` bits 37:1 of its own and the entry below, and a NAPOT entry compares under a mask of its trailing ones built by a prefix AND. Both depend only on the PMP registers, which change only between memory operations, so they sit off the pipe path. A priority chain picks the lowest match, whose R, W and L bits decide. The CSR stores an NA4 write as OFF, so NA4 never reaches the unit.

Ports and registers
-------------------

.. list-table::
   :header-rows: 1
   :widths: 42 8 10 40

   * - Signal
     - Dir
     - Stage
     - Meaning
   * - ``agu_tlb_lookup_valid_ag_i[p]``, ``agu_tlb_lookup_addr_ag_i[p]``
     - in
     - AG
     - lookup of VA[47:0], never for a drain
   * - ``agu_tlb_lookup_store_ag_i[p]``, ``agu_tlb_lookup_physical_ag_i[p]``
     - in
     - AG
     - store-class access, address already a PA
   * - ``tlb_agu_paddr_tag_o[p]``, ``tlb_agu_fault_tag_o[p]``, ``tlb_agu_miss_tag_o[p]``
     - out
     - TAG
     - PA, page fault, miss
   * - ``tlb_agu_pmp_fault_data_o[p]``
     - out
     - DATA
     - access fault (PMP, PA width or walker access fault)
   * - ``tlb_lq_walk_busy_o``
     - out
     -
     - a walk is in flight
   * - ``tlb_top_walk_req_*``, ``top_tlb_walk_req_ready_i``, ``top_tlb_walk_resp_*``
     - out, in
     -
     - walk request and response through the top's port registers
   * - ``sb_tlb_sfence_valid_i``, ``sb_tlb_sfence_i``, ``tlb_sb_sfence_done_o``
     - in, out
     -
     - SFENCE.VMA request (``sfence_req_t``) and its done pulse
   * - ``csr_tlb_pmp_cfg_i``, ``csr_tlb_pmp_addr_i``
     - in
     - DATA
     - PMP configuration and addresses
   * - ``top_tlb_xlate_ctx_i``
     - in
     - AG
     - translation context

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Flip-flops
     - Bits
   * - DTLB entries, 32 of 90 bits
     - 2,880
   * - lookup and context registers, AG to TAG and TAG to DATA, pipes 0 and 1
     - 127
   * - pipe 2 lookup and PMP stage registers (VA, physical flag and valid in TAG, doubleword PA, access fault and valid in DATA)
     - 89
   * - PMP stage registers
     - 82
   * - walk state, replacement pointer, SFENCE.VMA acknowledge
     - 66
   * - ``rdl_tlb`` total
     - 3,244
   * - PMP registers in ``rdl_top_csr``, counted in the port group of :doc:`../flow`
     - 704

Checker and testbench
---------------------

``rdl_tlb_checker`` asserts that an untranslated lookup returns VA[39:0] without fault or miss, that fault and miss are never high together, that matches are one-hot, that a walk request is held until taken and no second one is sent while busy, that responses come only for an outstanding walk and carry a valid leaf unless they fault, that busy falls only after a response, and that every SFENCE.VMA request gets exactly one done pulse in the next cycle.

``make test-unit-tlb`` builds ``dv/unit/tlb/rdl_tlb_tb.sv`` with ``rdl_top_csr``, so PMP is programmed through the CSR port. The bench answers walks from its own page table with random ready and latency, replays a parked access only while busy is low, checks every lookup against a reference written from the interface rules, and tracks which pages the DTLB must still hold and which must miss.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Stimulus
   * - ``perm``
     - every valid R, W, X encoding with each U, A, D and G, user and supervisor with each SUM and MXR, Sv39 and Sv48, loads and stores
   * - ``pmp``
     - 40 rounds of random PMP writes with locks, NA4 and W-only values, a read-back of all 18 registers and lookups near every boundary in each privilege
   * - ``sfence``
     - 64 rounds filling pages of two ASIDs, global and not, removed by each of the four forms, with and without a walk in flight and with the response in the request cycle
   * - ``reset``
     - reset with walks and lookups in flight, a lookup in the first cycle after it, every page missing once afterwards
   * - ``multi_miss``
     - lookups on every pipe in 95 % of cycles over a full table in Sv39, with two and three pipes missing in one cycle and misses during a walk, and every walk carrying the VPN of the lowest pipe that missed in the cycle before
   * - ``random``
     - eight segments of Sv39 or Sv48 with 12 or 48 leaves of every size, walker and PA-width faults, random PMP maps, 20 % to 100 % walker ready and context changes (seeds 1 to 4)
