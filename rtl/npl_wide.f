-GSESSIONS=8
-GCIR_TAPS=1016
-GADC_WIDTH=8
-f rtl/npl_files.f
