"""The wipe table as the specification builds it, kept apart from the model."""

WIPE_PAIRS = ((48, 5), (46, 14), (43, 22), (37, 31), (31, 37), (22, 43), (14, 46), (5, 48))


def wipe_table():
    """Cosines and sines of the 32 entries, index 8 x quarter + r."""
    cos_table = []
    sin_table = []
    for quarter in range(4):
        for cos, sin in WIPE_PAIRS:
            for _ in range(quarter):
                cos, sin = -sin, cos
            cos_table.append(cos)
            sin_table.append(sin)
    return tuple(cos_table), tuple(sin_table)
