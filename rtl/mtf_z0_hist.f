// top: mtf_z0_hist
+incdir+rtl
rtl/mtf_z0_hist_peak.v
rtl/mtf_z0_hist.v
