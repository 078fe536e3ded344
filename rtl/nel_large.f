+incdir+rtl/include
+incdir+rtl/hdr
rtl/common/nel_fifo.v
rtl/common/nel_ram_hold.v
rtl/common/nel_ram_dp.v
rtl/common/nel_ram_sp.v
rtl/fetch/nel_fetch.v
rtl/fetch/nel_fetch_stream.v
rtl/nal/nel_nal.v
rtl/nal/nel_nal_read.v
rtl/nal/nel_nal_scan.v
rtl/nal/nel_nal_feed.v
rtl/hdr/nel_hdr.v
rtl/hdr/nel_hdr_bits.v
rtl/hdr/nel_hdr_entry.v
rtl/hdr/nel_hdr_job.v
rtl/hdr/nel_hdr_lt.v
rtl/hdr/nel_hdr_pic.v
rtl/hdr/nel_hdr_pocs.v
rtl/hdr/nel_hdr_pps.v
rtl/hdr/nel_hdr_ps.v
rtl/hdr/nel_hdr_ptl.v
rtl/hdr/nel_hdr_pwt.v
rtl/hdr/nel_hdr_rps.v
rtl/hdr/nel_hdr_scl.v
rtl/hdr/nel_hdr_seg.v
rtl/hdr/nel_hdr_slice.v
rtl/hdr/nel_hdr_slice_tail.v
rtl/hdr/nel_hdr_sps.v
rtl/hdr/nel_hdr_sps_lt.v
rtl/hdr/nel_hdr_vui.v
rtl/hdr/nel_hdr_wr.v
rtl/out/nel_out.v
rtl/out/nel_out_source.v
rtl/eng/nel_ade.v
rtl/eng/nel_ade_lps.v
rtl/eng/nel_bin.v
rtl/eng/nel_ctu.v
rtl/eng/nel_ctu_byp.v
rtl/eng/nel_ctu_cand.v
rtl/eng/nel_ctu_cand_qt.v
rtl/eng/nel_ctu_ctl.v
rtl/eng/nel_ctu_intra.v
rtl/eng/nel_ctu_ipm.v
rtl/eng/nel_ctu_nbr.v
rtl/eng/nel_ctu_pu.v
rtl/eng/nel_ctu_rec.v
rtl/eng/nel_ctu_sao.v
rtl/eng/nel_ctu_tt.v
rtl/eng/nel_ctu_tt_cand.v
rtl/eng/nel_ctu_walk.v
rtl/eng/nel_ctx.v
rtl/eng/nel_ctx_init.v
rtl/eng/nel_eng.v
rtl/eng/nel_eng_ctl.v
rtl/eng/nel_eng_desc.v
rtl/eng/nel_eng_emit.v
rtl/eng/nel_eng_range.v
rtl/eng/nel_eng_raster.v
rtl/eng/nel_eng_seq.v
rtl/eng/nel_feed.v
rtl/eng/nel_res.v
rtl/eng/nel_res_byp.v
rtl/eng/nel_res_byp_level.v
rtl/eng/nel_res_stat.v
rtl/eng/nel_res_byp_suffix.v
rtl/eng/nel_res_byp_walk.v
rtl/eng/nel_res_cand.v
rtl/eng/nel_res_look.v
rtl/eng/nel_res_rec.v
rtl/eng/nel_res_scan4.v
rtl/eng/nel_res_scan4_inv.v
rtl/eng/nel_res_scansb.v
rtl/eng/nel_res_scansb_inv.v
rtl/eng/nel_res_sig.v
rtl/eng/nel_res_sigctx.v
rtl/csr/nel_csr.v
rtl/sched/nel_sched.v
rtl/top/nel_top.v
rtl/top/nel_top_large.v
