# M54 against the unmutated pick at one queue per subscriber, the smallest build with the loop
# The loop's temporaries, keep flags and normal backlog flags are left
# unmatched, because their final values differ by one pass. The class choice is amended into every partition
# that reads it, the one-hot choice included, so that a cut cannot offer a
# class at the class count.
[gold]
read_slang -I%GOLD%/rtl/include -D ETM_NUM_SUBSCRIBERS=256 -D ETM_QUEUES_PER_SUBSCRIBER=1 -D ETM_NUM_DESCRIPTORS=4096 --top etm_sch_pick %GOLD%/rtl/etm_sch_pick.v
prep -top etm_sch_pick

[gate]
read_slang -I%GATE%/rtl/include -D ETM_NUM_SUBSCRIBERS=256 -D ETM_QUEUES_PER_SUBSCRIBER=1 -D ETM_NUM_DESCRIPTORS=4096 --top etm_sch_pick %GATE%/rtl/etm_sch_pick.v
prep -top etm_sch_pick

[match *]
gold-nomatch elig_after
gold-nomatch serv_after
gold-nomatch remain
gold-nomatch k
gold-nomatch j
gold-nomatch q_keep
gold-nomatch q_nb

[partition *]
amend chosen
amend chosen_hot
amend com_hot
amend exc_hot
amend q_cls
amend cpick_cls
amend pick_class
amend com_pick
amend exc_pick
amend exc_open
amend exc_owing
amend exc_cand

[strategy simple]
use sat
depth 2
