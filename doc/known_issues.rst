Known issues
============

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Item
     - Reason
   * - power-down and self-refresh
     - deferred until capture and host traffic pass at the top level; the
       ``idle_pd`` and ``idle_sr`` fields are stored and have no effect
   * - tests of controller-initiated updates at an interval
     - the update sequencer's PHY-initiated path comes first, and no test
       sets ``ctrlupd_interval`` yet
   * - coverage and mutant CI targets
     - they need every unit running at the top level
   * - place and route
     - runs outside the per-landing CI, after synthesis of the full design
       meets timing
