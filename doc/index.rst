Alphard-PHY
===========

Alphard-PHY is the digital receive DSP of a four-pair 1000BASE-T PHY, with a
100BASE-TX receive mode in build T. These pages are its specification and user
guide.

.. toctree::
   :maxdepth: 1

   interface
   formats
   datapath
   units/tx
   units/afe_ctl
   units/cancellers
   units/equalizers
   units/timing
   units/deskew
   units/seq
   units/diag
   model
   replay
   verification
   layout
   mutants
   design_review
   known_issues
