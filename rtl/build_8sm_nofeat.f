+define+IMD_CLUSTER_SMS=8
+define+IMD_NO_MCAST
+define+IMD_NO_FPAMO
+define+IMD_NO_ECC
-f rtl/imd.f
