Test plan
=========

Tests are cocotb testbenches on Verilator, run by ``make test``. Each is self-checking
against the reference model or an independent Python reference, on fixed seeds, with
assertions on and random initial state. A test listed as planned has not been written yet.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - area
     - case
     - status
   * - adaptation
     - delay step at sample 1,200 of a 2,048-sample capture with no baseline (R2-1)
     - planned
   * - adaptation
     - 30 dB feedback SNR, unchanged bank and a bank 2 dB worse, judged over several captures
       (R2-2, DR-5)
     - planned
   * - adaptation
     - cross term with d = 0 beside memory tap 0, solve not singular (R2-3)
     - planned
   * - adaptation
     - adaptation switched off while a job writes a bank (R2-4)
     - planned
   * - adaptation
     - carrier gain commit during correlation aborts the job (R2-6, DR-4)
     - planned
   * - adaptation
     - rollback after over-power, three failed captures and a PA fault during a trial (DR-1)
     - planned
   * - adaptation
     - single tone and silence rejected, NR accepted (DR-6)
     - planned
   * - capture
     - capture length change while the engine and export own slots (DR-7)
     - planned at top level
   * - import
     - commit during a slowed import (DR-2)
     - planned at top level
