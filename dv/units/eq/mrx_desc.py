# ============================================================================
# mrx_desc.py : symbol descriptor packing for unit tests
# ============================================================================

FIELDS = {
    "FRAME": (0, 8),
    "SYMBOL": (8, 8),
    "BANK": (16, 1),
    "FFT_LOG2": (17, 4),
    "GUARD": (21, 2),
    "WIN_OFFSET": (23, 11),
    "KIND": (34, 2),
    "PRE_LAYER": (36, 1),
    "BURST_START": (37, 1),
    "BURST_END": (38, 1),
    "BURST_SYM": (39, 8),
    "SEG_START": (47, 1),
    "USER": (48, 4),
    "MOD0": (52, 2),
    "MOD1": (54, 2),
    "FIT_MODE": (56, 2),
    "LB": (58, 4),
    "LA": (62, 3),
    "ANT_MASK": (65, 4),
    "REPORT": (69, 3),
    "STEP_ACC": (72, 4),
    "DROP": (76, 1),
    "CLUSTER_SIZE": (77, 6),
    "FIRST_SC": (83, 12),
    "NUM_CLUSTERS": (95, 10),
    "PERIOD": (105, 2),
    "RBOOST0": (107, 16),
    "RBOOST1": (123, 16),
    "FFT_SHIFT": (139, 4),
    "NOISE_FLOOR": (143, 24),
    "LLR_SHIFT": (167, 4),
    "ML_M": (171, 3),
    "FRAME_LAST": (174, 1),
}

KIND_SKIP, KIND_DATA, KIND_PREAMBLE = 0, 1, 2


def pack(**fields):
    value = 0
    for name, field_value in fields.items():
        low, width = FIELDS[name]
        assert 0 <= field_value < (1 << width), f"{name}={field_value} does not fit"
        value |= field_value << low
    return value


def field(desc, name):
    low, width = FIELDS[name]
    return (desc >> low) & ((1 << width) - 1)
