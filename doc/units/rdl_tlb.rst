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
     - permission check of one entry for one pipe (64 instances)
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
   * - ``agu_tlb_lookup_physical_ag_i[p]``
     - in
     - AG
     - the address is already the PA of an earlier lookup of the same access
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
     - a walk is in flight. An entry waiting with ``WAIT_WALK`` is released while it is low.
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

The lookup address and kind are registered at the end of AG, together with the translation context, so the TAG and DATA stages of a lookup see the context of its AG cycle. In TAG every valid entry compares its VPN with VA[47:12] at its own page size (36 bits for 4 KB, 27 for 2 MB, 18 for 1 GB) and its ASID with the context's unless it is global. Beside the compare, each entry builds its PA bits 39:12 (its PPN above the page size and the VA below it) and its page and access fault bits for the pipe's access kind, with its own ``rdl_tlb_perm``. At most one entry matches, so the PA and the fault bits are taken through an AND-OR mux, and only that mux follows the match on the TAG path. When translation is off, the PA is VA[39:0] and the outputs show neither fault nor miss. A physical lookup is treated the same way: it is the replay of an access that was translated and passed PMP before it had to wait, so it returns its address bits 39:0, starts no walk and gets no PMP check in DATA.

The fault bits follow the rules of the interface. A miss sets ``tlb_agu_miss_tag_o`` and leaves the fault output low. A page fault leaves the miss output low and raises no access fault in DATA. The PA, the store bit and the entry's access fault are registered at the end of TAG for the PMP check in DATA. ``tlb_agu_pmp_fault_data_o`` is only meaningful for an access that had neither fault nor miss in TAG, because the pipe ignores it otherwise.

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
     - PA bits 39:12. The bits below the page size are taken from the VA.
   * - u, r, w, x, d
     - 5
     - PTE bits. An entry with r, w and x clear is a page-fault entry.
   * - access
     - 1
     - the access faults in DATA: walker access fault, or leaf PPN bits above PA bit 39

A response is entered as follows. A walker page fault, or a leaf with A clear, becomes a 4 KB page-fault entry with every permission bit clear. A walker access fault becomes a 4 KB entry with the access bit set and every permission bit clear, so it fails with an access fault. A leaf at level 3 becomes a 1 GB entry whose PPN bits 26:18 come from VA bits 38:30 of the walk. A leaf with PTE bits 53:38 not all zero is entered with its permissions and the access bit set, so its permission faults still rank first.

A fill first clears every entry that overlaps the new one for some ASID: the two pages overlap at the larger of the two sizes, and either is global or both carry the context's ASID. This keeps the match one-hot after a change of context and after a global leaf meets a non-global one.

The fill goes to the lowest-numbered invalid entry. When every entry is valid it goes to the entry named by a 5-bit round-robin pointer, which then advances by one. A fill therefore survives at least 31 later fills, so the accesses that waited on its walk always find it.

Walks
-----

``rdl_tlb_walk`` starts a walk when a lookup misses in TAG and no walk is busy. Pipe 0 has priority when both pipes miss. The request is registered and held until the top's buffer takes it, and ``tlb_lq_walk_busy_o`` stays high from the cycle after the miss until the cycle after the response. An access that misses while a walk is busy starts no walk and waits with ``WAIT_WALK``. Because the wait is a level, an access whose result reaches the LQ after the walk has already ended is released at once.

The response is written in the cycle it arrives, so a lookup in that cycle still misses and waits, and lookups from the next cycle see the entry. Busy falls in the same edge. The walk keeps the mode and ASID of the context of the miss that started it. The entry takes that ASID, and the response is dropped when the context has a different mode or ASID by then.

SFENCE.VMA
----------

A request removes the matching entries at the end of its cycle, by the four rules of the interface, and ``tlb_sb_sfence_done_o`` pulses in the next cycle. When a walk is busy at the request, its response is dropped when it arrives. A fill in the request cycle is dropped as well. Busy still falls after the dropped response, and the waiting accesses look up again.

PMP
---

``rdl_tlb_pmp`` compares PA bits 39:3 with all 16 entries in parallel. A TOR entry compares with two 37-bit magnitude comparators (``pmpaddr`` bits 37:1 of its own and of the entry below). A NAPOT entry compares under a mask of its trailing ones, built by a prefix AND over ``pmpaddr``. Because the PMP registers change only between memory operations, both depend only on register values and sit off the pipe path. The lowest-numbered match is picked by a priority chain and its R, W and L bits decide. An NA4 write cannot reach the unit, because the CSR stores it as OFF.

Registers
---------

The DTLB entries, the lookup registers of both pipes, the PMP stage registers and the walk state are flip-flops. The entries are not held in register-file macros, because the PA of a hit is needed in TAG, and a macro read would only deliver it in DATA.

.. list-table:: Flip-flops (``make synth``)
   :header-rows: 1
   :widths: 60 20

   * - Group
     - Flops
   * - DTLB entries (32 of 90 bits)
     - 2,880
   * - lookup and context registers, AG to TAG and TAG to DATA
     - 127
   * - PMP stage registers
     - 82
   * - walk state, replacement pointer, SFENCE.VMA acknowledge
     - 66
   * - ``rdl_tlb`` total
     - 3,155
   * - PMP registers in ``rdl_top_csr`` (96 configuration and 608 address bits)
     - 704

The PMP registers sit in ``rdl_top_csr``, so the flop budget in ``doc/flow.rst`` counts them in the port group, not with the TLB.

Testbench
---------

``make test-unit-tlb`` builds ``dv/unit/tlb/rdl_tlb_tb.sv`` with ``rdl_top_csr`` beside the unit, so the PMP registers are programmed through the CSR port, and runs each case below. The testbench keeps its own page table of leaves and walker faults, answers walks from it with random ready and latency, and replays a parked access only while ``tlb_lq_walk_busy_o`` is low, as the LQ does. Every lookup is checked against a reference written from the interface rules: the PA, the page fault in TAG and the access fault in DATA, with its own PMP model. The testbench also follows which pages must be held by the DTLB (walked, not removed, and fewer than 33 since the last eviction could have happened) and which must miss (removed by SFENCE.VMA or reset), and checks each lookup against that.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Stimulus
   * - ``perm``
     - every valid R, W, X encoding with each U, A, D and G value, under user and supervisor mode with each SUM and MXR value, in Sv39 and Sv48, loads and stores
   * - ``pmp``
     - 40 rounds of random PMP writes with locks, NA4 and W-only values, each followed by a read-back of all 18 registers and lookups near every region boundary in machine, supervisor and user mode
   * - ``sfence``
     - 64 rounds that fill pages of two ASIDs, global and not, then remove them with each of the four forms, with and without a walk in flight, and with the response in the request cycle
   * - ``reset``
     - reset with walks and lookups in flight, a lookup in the first cycle after it, and the check that every page misses once afterwards
   * - ``random``
     - eight segments of Sv39 or Sv48 with 12 or 48 leaves of every size, walker faults, PA-width faults, random PMP maps, walker backpressure from 20 % to 100 % ready and context changes that keep the entries (seeds 1 to 4)

Checker
-------

``rdl_tlb_checker`` asserts that an untranslated lookup returns VA[39:0] with no fault or miss, that fault and miss are never high together, that the entries matching one lookup are one-hot, that a walk request is held unchanged until taken, that no second walk is sent while one is busy, that a response arrives only while a walk is outstanding, that a non-fault response carries a valid leaf, that busy falls only after a response, and that every SFENCE.VMA request is followed by exactly one done pulse in the next cycle.
