rdl_coh
=======

``rdl_coh`` is the MESI agent between ``rdl_mshr`` and the cluster port buffers in ``rdl_top``. In this release it connects the MSHRs to the request, response and snoop response channels and refuses every snoop.

Channels
--------

Each channel is passed through as wires, with valid, ready and payload unchanged, so no bubble and no register is added. The port buffers in ``rdl_top`` hold two messages per channel.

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

The agent has no registers in this release. ``clk_i`` and ``rst_ni`` are kept in the port list for the snoop pipeline.

Assertions
----------

``rtl/assert/rdl_coh_checker.sv`` is bound into ``rdl_coh``. It checks that no snoop is offered, since a single-core system sends none, that snoop ready never rises while one is, that all three channels pass without delay or change, that the request and snoop response stay stable under backpressure, that PutM beats are adjacent and that only GrantAck goes out on the snoop response channel.

Testing
-------

The agent is tested together with ``rdl_mshr`` by ``make -f dv/unit/mshr/unit.mk test-unit-mshr`` (see :doc:`rdl_mshr`). The testbench checks the pass-through of every channel in every cycle and that snoop ready stays low.

Not built yet
-------------

Snoop handling (a snoop matched against the MSHRs and victim entries, ``SNOOP_INV`` and ``SNOOP_SHARED``, ``SRESP_SNOOP_ACK`` and ``SRESP_SNOOP_ACK_DATA``) and the LR reservation will be added in this unit. Snoop responses will then share the snoop response channel with GrantAck.
