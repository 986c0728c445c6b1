-f rtl/mct_common.f
-GNumSiso=16
-GNumQueues=8
-GAxiDataW=256
