# M51 against the unmutated wrapper at 16 entries; the line does not depend on the depth
[gold]
read_slang -I%GOLD%/rtl/include -G DEPTH=16 -G WIDTH=8 --top etm_ram_ecc %GOLD%/rtl/etm_ram_ecc.v %GOLD%/rtl/etm_ram.v %GOLD%/rtl/etm_ecc_enc.v %GOLD%/rtl/etm_ecc_dec.v %GOLD%/rtl/etm_ecc_err.v %GOLD%/rtl/etm_ecc_scrub.v
prep -top etm_ram_ecc
memory_map

[gate]
read_slang -I%GATE%/rtl/include -G DEPTH=16 -G WIDTH=8 --top etm_ram_ecc %GATE%/rtl/etm_ram_ecc.v %GATE%/rtl/etm_ram.v %GATE%/rtl/etm_ecc_enc.v %GATE%/rtl/etm_ecc_dec.v %GATE%/rtl/etm_ecc_err.v %GATE%/rtl/etm_ecc_scrub.v
prep -top etm_ram_ecc
memory_map

[strategy simple]
use sat
depth 4
