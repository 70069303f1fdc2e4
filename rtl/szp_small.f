// Small build
-GNUM_SESSIONS=1
-GNUM_ACCOUNTS=256
-GNUM_INSTRUMENTS=4096
-GNUM_HANDLES=8192
-f rtl/szp_large.f
