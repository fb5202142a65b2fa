[gold]
read_slang -Irtl rtl/mtf_crc16_64.v --top mtf_crc16_64
hierarchy -top mtf_crc16_64
proc
opt_clean -purge

[gate]
read_slang -Ibuild/mutants/eqy/M01/rtl build/mutants/eqy/M01/rtl/mtf_crc16_64.v --top mtf_crc16_64
hierarchy -top mtf_crc16_64
proc
opt_clean -purge

[strategy sby]
use sby
depth 5
engine smtbmc yices
