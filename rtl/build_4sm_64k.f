+define+IMD_CLUSTER_SMS=4
+define+IMD_SMEM_KIB=64
-f rtl/imd.f
