+define+ETM_NUM_SUBSCRIBERS=2048
+define+ETM_QUEUES_PER_SUBSCRIBER=8
+define+ETM_NUM_DESCRIPTORS=16384
