+incdir+rtl
rtl/asap7/mh_ram_sp.v
rtl/mh_mem.v
rtl/mh_filt_lane.v
rtl/mh_filt_acc.v
rtl/mh_filt.v
rtl/mh_recip_seed.v
rtl/mh_recip.v
rtl/mh_norm_step.v
rtl/mh_norm.v
rtl/mh_dtd_leak.v
rtl/mh_dtd_mant.v
rtl/mh_dtd_mul.v
rtl/mh_dtd_ncc.v
rtl/mh_dtd_db.v
rtl/mh_dtd_flags.v
rtl/mh_dtd.v
rtl/mh_frame_in.v
rtl/mh_frame_seq.v
rtl/mh_frame_out.v
rtl/mh_frame.v
rtl/mh_tone_path.v
rtl/mh_tone.v
rtl/mh_nlp_refit_shape.v
rtl/mh_nlp_refit_gain.v
rtl/mh_nlp_refit_recip.v
rtl/mh_nlp_refit_coef.v
rtl/mh_nlp_refit.v
rtl/mh_nlp_path.v
rtl/mh_nlp.v
rtl/mh_regs_chan.v
rtl/mh_regs_tail.v
rtl/mh_regs.v
rtl/mh_lec.v
