# M91 against the unmutated activation service at the smallest four-queue
# build; the wider zero padding is cut back to the 14-bit subscriber select.
# The filter and the activation queues hold no mutated line and are compared
# at their pins.
[gold]
read_slang -I%GOLD%/rtl/include -D ETM_NUM_SUBSCRIBERS=256 -D ETM_QUEUES_PER_SUBSCRIBER=4 -D ETM_NUM_DESCRIPTORS=4096 --blackboxed-module etm_sch_act_filter --blackboxed-module etm_fifo --top etm_sch_act %GOLD%/rtl/etm_sch_act.v %GOLD%/rtl/etm_sch_act_filter.v %GOLD%/rtl/etm_fifo.v %GOLD%/rtl/etm_sch_memb.v %GOLD%/rtl/etm_sch_ram_buf.v %GOLD%/rtl/etm_sch_ram.v %GOLD%/rtl/etm_ram.v
prep -top etm_sch_act

[gate]
read_slang -I%GATE%/rtl/include -D ETM_NUM_SUBSCRIBERS=256 -D ETM_QUEUES_PER_SUBSCRIBER=4 -D ETM_NUM_DESCRIPTORS=4096 --blackboxed-module etm_sch_act_filter --blackboxed-module etm_fifo --top etm_sch_act %GATE%/rtl/etm_sch_act.v %GATE%/rtl/etm_sch_act_filter.v %GATE%/rtl/etm_fifo.v %GATE%/rtl/etm_sch_memb.v %GATE%/rtl/etm_sch_ram_buf.v %GATE%/rtl/etm_sch_ram.v %GATE%/rtl/etm_ram.v
prep -top etm_sch_act

[strategy simple]
use sat
depth 2
