// top: mtf_kf
+incdir+rtl
rtl/mtf_ram_1r1w.v
rtl/mtf_kf_recip.v
rtl/mtf_kf_view_product.v
rtl/mtf_kf_view_numerator.v
rtl/mtf_kf_view_residual.v
rtl/mtf_kf_view_gain.v
rtl/mtf_kf_view_state.v
rtl/mtf_kf_view.v
rtl/mtf_kf_update.v
rtl/mtf_kf_prep.v
rtl/mtf_kf_engine.v
rtl/mtf_kf.v
