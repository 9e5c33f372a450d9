+define+ETM_NUM_SUBSCRIBERS=256
+define+ETM_QUEUES_PER_SUBSCRIBER=2
+define+ETM_NUM_DESCRIPTORS=4096
