-f rtl/mct_common.f
-GNumSiso=4
-GNumQueues=4
-GAxiDataW=128
