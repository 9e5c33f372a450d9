# M46 against the unmutated bank at four entries; the line does not depend on the depth
[gold]
read_slang -I%GOLD%/rtl/include -G DEPTH=4 --top etm_sts_bank %GOLD%/rtl/etm_sts_bank.v %GOLD%/rtl/etm_ram.v
prep -top etm_sts_bank
memory_map

[gate]
read_slang -I%GATE%/rtl/include -G DEPTH=4 --top etm_sts_bank %GATE%/rtl/etm_sts_bank.v %GATE%/rtl/etm_ram.v
prep -top etm_sts_bank
memory_map

[strategy simple]
use sat
depth 4
