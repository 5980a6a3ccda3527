-GSESSIONS=8
-GCIR_TAPS=1016
-GADC_WIDTH=6
-f rtl/npl_files.f
