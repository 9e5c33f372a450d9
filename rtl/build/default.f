+define+ETM_NUM_SUBSCRIBERS=16384
+define+ETM_QUEUES_PER_SUBSCRIBER=4
+define+ETM_NUM_DESCRIPTORS=65536
