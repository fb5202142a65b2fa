// top: mtf_ram_1p mtf_ram_1r1w mtf_reset_sync
rtl/mtf_ram_1p.v
rtl/mtf_ram_1r1w.v
rtl/mtf_reset_sync.v
