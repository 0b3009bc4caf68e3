Known issues
============

This is the one list of missed targets, failing tests kept in the suite,
features not yet built and weaknesses found. Each entry has a line and a
reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
