+define+ETM_NUM_SUBSCRIBERS=256
+define+ETM_QUEUES_PER_SUBSCRIBER=4
+define+ETM_NUM_DESCRIPTORS=4096
+define+ETM_RAM_MACRO_BITS=255
