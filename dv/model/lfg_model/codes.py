"""Code configurations that the tests build for themselves: maximal LFSRs, Gold pairs, memory codes."""

from .code import CodeConfig, Lfsr, SOURCE_LFSR, SOURCE_MEMORY, LFSR_MASK


def register_period(feedback, degree, galois, limit=None):
    """Steps until a degree-n register started at 1 returns to 1, or None past the limit."""
    low_mask = (1 << degree) - 1
    lfsr = Lfsr(feedback=feedback, galois=galois)
    limit = limit or (1 << degree)
    state = 1
    for step in range(1, limit + 1):
        state = lfsr.step(state)
        if state & low_mask == 1:
            return step
    return None


def maximal_masks(degree, galois, count, rng):
    """Feedback masks of degree-n registers with period 2^n - 1, drawn at random."""
    found = []
    top = 1 << (degree - 1)
    while len(found) < count:
        mask = int(rng.integers(0, top)) | top
        if mask in found:
            continue
        if register_period(mask, degree, galois) == (1 << degree) - 1:
            found.append(mask)
    return found


def gold_config(rng, degree=10, length=None, galois_a=False, galois_b=False, sec_len=1, sec_code=0):
    """Two maximal registers combined; register B reads two random stages, which shifts its sequence."""
    length = length or (1 << degree) - 1
    mask_a = maximal_masks(degree, galois_a, 1, rng)[0]
    mask_b = maximal_masks(degree, galois_b, 1, rng)[0]
    stages = rng.choice(degree, size=2, replace=False)
    output_b = int((1 << int(stages[0])) | (1 << int(stages[1])))
    full = (1 << degree) - 1
    seed_a = int(rng.integers(1, full + 1))
    seed_b = int(rng.integers(1, full + 1))
    return CodeConfig(
        source=SOURCE_LFSR,
        combine=True,
        length=length,
        lfsr_a=Lfsr(mask_a, 1 << (degree - 1), seed_a & LFSR_MASK, min(length, full), galois_a),
        lfsr_b=Lfsr(mask_b, output_b, seed_b & LFSR_MASK, min(length, full), galois_b),
        sec_len=sec_len,
        sec_code=sec_code,
    )


def truncated_config(rng, degree, length, reset_a, reset_b, galois=False, sec_len=1, sec_code=0):
    """Long code from two registers cut short by their reset lengths."""
    mask_a, mask_b = maximal_masks(degree, galois, 2, rng)
    full = (1 << degree) - 1
    return CodeConfig(
        source=SOURCE_LFSR,
        combine=True,
        length=length,
        lfsr_a=Lfsr(mask_a, 1 << (degree - 1), full, reset_a, galois),
        lfsr_b=Lfsr(mask_b, 1 << (degree - 1), int(rng.integers(1, full + 1)), reset_b, galois),
        sec_len=sec_len,
        sec_code=sec_code,
    )


def random_chips(rng, length):
    return [int(bit) for bit in rng.integers(0, 2, size=length)]


def memory_config(length, mem_base, sec_len=1, sec_code=0):
    return CodeConfig(source=SOURCE_MEMORY, length=length, mem_base=mem_base, sec_len=sec_len, sec_code=sec_code)


def random_secondary(rng, length):
    bits = 0
    for index, bit in enumerate(rng.integers(0, 2, size=length)):
        bits |= int(bit) << index
    return bits


def config_to_dict(config):
    def lfsr(item):
        return {"feedback": item.feedback, "output": item.output, "seed": item.seed, "reset": item.reset,
                "galois": item.galois}
    return {"source": config.source, "combine": config.combine, "length": config.length,
            "mem_base": config.mem_base, "lfsr_a": lfsr(config.lfsr_a), "lfsr_b": lfsr(config.lfsr_b),
            "sec_len": config.sec_len, "sec_code": hex(config.sec_code)}


def config_from_dict(data):
    return CodeConfig(
        source=data["source"], combine=data["combine"], length=data["length"], mem_base=data["mem_base"],
        lfsr_a=Lfsr(**data["lfsr_a"]), lfsr_b=Lfsr(**data["lfsr_b"]), sec_len=data["sec_len"],
        sec_code=int(data["sec_code"], 16))

