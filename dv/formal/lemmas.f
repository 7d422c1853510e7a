-D GRT_FORMAL_LEMMAS
-D GRT_FORMAL_TAG_STATE
-D GRT_FORMAL_TAG_ALLOC
-D GRT_FORMAL_MAP_RECOVERY
