# M62 against the unmutated table at two sources of eight address bits; the
# line sets a default that every path using it overwrites. The default itself
# is left unmatched, and the address select is amended into the partition
# that reads it.
[gold]
read_slang -I%GOLD%/rtl/include -G SOURCES=2 -G ADDR_W=8 --top etm_ecc_table %GOLD%/rtl/etm_ecc_table.v %GOLD%/rtl/etm_ecc_err.v
prep -top etm_ecc_table

[gate]
read_slang -I%GATE%/rtl/include -G SOURCES=2 -G ADDR_W=8 --top etm_ecc_table %GATE%/rtl/etm_ecc_table.v %GATE%/rtl/etm_ecc_err.v
prep -top etm_ecc_table

[match *]
gold-nomatch uncorr_addr

[partition *]
amend worst_addr
amend any_uncorr

[strategy simple]
use sat
depth 4
