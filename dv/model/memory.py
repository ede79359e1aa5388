PAGE_BITS = 12
PAGE_SIZE = 1 << PAGE_BITS


class SparseMemory:
    """Byte memory over the 32-bit address space; unwritten bytes read as zero."""

    def __init__(self):
        self.pages = {}

    def read(self, addr, n):
        out = bytearray()
        addr &= 0xFFFFFFFF
        while n > 0:
            page, offset = addr >> PAGE_BITS, addr & (PAGE_SIZE - 1)
            count = min(n, PAGE_SIZE - offset)
            data = self.pages.get(page)
            out += data[offset:offset + count] if data is not None else bytes(count)
            addr = (addr + count) & 0xFFFFFFFF
            n -= count
        return bytes(out)

    def write(self, addr, data):
        data = bytes(data)
        addr &= 0xFFFFFFFF
        position = 0
        while position < len(data):
            page, offset = addr >> PAGE_BITS, addr & (PAGE_SIZE - 1)
            count = min(len(data) - position, PAGE_SIZE - offset)
            store = self.pages.setdefault(page, bytearray(PAGE_SIZE))
            store[offset:offset + count] = data[position:position + count]
            addr = (addr + count) & 0xFFFFFFFF
            position += count
