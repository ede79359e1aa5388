_written = {}   # record path -> value last written, since a read in the step of a write gets the old one


def record_flips(checker, copy, mask):
    """Adds the bits of mask, flipped in one copy, to the flip record of the rgv_copies_chk instance
    checker, which excuses them until the next rising edge."""
    handle = checker.flips
    value = _written.get(handle._path)
    if value is None:
        value = int(handle.value)
    value ^= mask << (copy * (len(handle) // 3))
    _written[handle._path] = value
    handle.value = value
