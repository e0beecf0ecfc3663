Known issues
============

Each failing test, missed target, unbuilt feature and known weakness of the design or its checks is
listed here with its reason. A failing test is named by its make target in double back quotes
(for example ``test-name``), and ``make test`` reports it without failing the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
