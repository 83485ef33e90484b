Dannevirke-DSP
==============

.. toctree::
   :maxdepth: 2

   overview
   interface
   units/fe
   units/cdc
   units/ted
   units/rsm
   units/meq
   units/mup
   units/foe
   units/cpr
   units/frm
   units/dmp
   units/ctl
   verification
   design_review
