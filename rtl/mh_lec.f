+incdir+rtl
rtl/mh_ram_sp.v
rtl/mh_mem.v
rtl/mh_filt.v
rtl/mh_recip_seed.v
rtl/mh_recip.v
rtl/mh_norm.v
rtl/mh_frame.v
rtl/mh_regs.v
rtl/mh_lec.v
