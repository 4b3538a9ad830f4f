--unroll-limit=2000000
-f rtl/acf.f
