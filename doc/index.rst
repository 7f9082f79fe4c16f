Lourdes-GNSS documentation
==========================

.. toctree::
   :maxdepth: 2

   interface
   tracking/loop
   tracking/discrim
   design/corr_bank
   design/infra
   design/host
   design/lock
   design/gain
   design/acq
   design/notch
   verification
   verification_tracking
   design_review
   known_issues
