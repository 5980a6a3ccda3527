-GSESSIONS=1
-GCIR_TAPS=512
-GADC_WIDTH=5
-f rtl/npl_files.f
