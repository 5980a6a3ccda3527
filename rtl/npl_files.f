+incdir+rtl/include
rtl/common/npl_rst_sync.v
rtl/common/npl_ram_sp.v
rtl/top/npl_top.v
