+define+IMD_CLUSTER_SMS=7
+define+IMD_BANKS=16
-f rtl/imd.f
