Basalt-NoC documentation
========================

.. toctree::
   :maxdepth: 2

   architecture
   packets
   units/common_cells
   units/router
   units/ini_ni
   units/rob
   units/tgt_ni
   units/adapter
   units/qos_regulator
   units/ras
   units/mcast
   registers
   integration
   layout
   testplan
   testplan_router
   testplan_regblock
   testplan_qos
   testplan_rob
   testplan_units
   known_issues
