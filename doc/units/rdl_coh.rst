rdl_coh
=======

``rdl_coh`` is the MESI agent between ``rdl_mshr`` and the cluster port buffers in ``rdl_top``. In this release it connects the MSHRs to the request, response and snoop response channels and refuses every snoop.

Channels
--------

Each channel is passed through as wires, with valid, ready and payload unchanged, so no bubble and no register is added. The port buffers in ``rdl_top`` hold two messages per channel.

The request port has a full register toward the L2 and a skid entry behind it that keeps every field but the data. When a PutM beat moves from the skid to the port register, its data is read again from the victim entry in ``rdl_mshr``, which keeps the line until the PutAck. A Get carries no data. The L2 must send a PutAck only after it has taken both beats of the PutM, and the top-level checker reports an early one.

The snoop response buffer keeps only ``txn_id`` and ``line_addr``, because GrantAck is the only snoop response in this release. Its ``op`` is ``SRESP_GRANT_ACK``, and ``beat`` and ``data`` are zero.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Cluster channel
     - MSHR side
     - Messages
   * - request (``coh_top_req_*``)
     - ``mshr_coh_req_*``
     - GetS, GetM, PutM
   * - response (``top_coh_resp_*``)
     - ``coh_mshr_resp_*``
     - grants, PutAck
   * - snoop (``top_coh_snoop_*``)
     - none
     - never accepted
   * - snoop response (``coh_top_sresp_*``)
     - ``mshr_coh_grant_ack_*``
     - GrantAck

``coh_top_snoop_ready_o`` is held low, so a snoop is never accepted. The single-core L2 model sends none. A snoop that did arrive would wait in the port buffer forever, which the bound checker reports.

Registers
---------

The agent has no registers in this release. ``clk_i`` and ``rst_ni`` are kept in the port list for the snoop pipeline. The cluster port buffers in ``rdl_top`` count as follows in synthesis.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Buffer
     - Flip-flops
   * - request port register and skid
     - 342 (298 for the register, 42 for the skid, 2 valid bits)
   * - response buffer
     - 532
   * - snoop response buffer
     - 80

Assertions
----------

``rtl/assert/rdl_coh_checker.sv`` is bound into ``rdl_coh``. It checks that no snoop is offered, since a single-core system sends none, that snoop ready never rises while one is, that all three channels pass without delay or change, that the request and snoop response stay stable under backpressure, that PutM beats are adjacent and that only GrantAck, with beat 0 and no data, goes out on the snoop response channel.

``rtl/assert/rdl_top_checker.sv`` is bound into ``rdl_top``. It checks that the request port skid hands over the data that entered it, that the skid is used only behind a full port register, that request ready follows the skid, that both cluster outputs stay stable under backpressure, and that no PutAck arrives before the L2 has taken both beats of its PutM.

Testing
-------

The agent is tested together with ``rdl_mshr`` by ``make -f dv/unit/mshr/unit.mk test-unit-mshr`` (see :doc:`rdl_mshr`). The testbench checks the pass-through of every channel in every cycle and that snoop ready stays low.

Not built yet
-------------

Snoop handling (a snoop matched against the MSHRs and victim entries, ``SNOOP_INV`` and ``SNOOP_SHARED``, ``SRESP_SNOOP_ACK`` and ``SRESP_SNOOP_ACK_DATA``) and the LR reservation will be added in this unit. Snoop responses will then share the snoop response channel with GrantAck, and the snoop response buffer will need its ``beat`` and ``data`` fields back.
