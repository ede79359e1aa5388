import struct

PT_LOAD = 1
SHT_SYMTAB = 2
EM_RISCV = 243


class ElfError(Exception):
    pass


class ElfImage:
    def __init__(self, entry, segments, symbols):
        self.entry = entry
        self.segments = segments  # (address, memory size) of each loaded segment
        self.symbols = symbols


def load_elf(path, mem):
    """Copies the PT_LOAD segments of a little-endian ELF32 RISC-V file into mem."""
    with open(path, "rb") as handle:
        image = handle.read()
    if image[:4] != b"\x7fELF" or image[4] != 1 or image[5] != 1:
        raise ElfError(f"{path}: not a little-endian ELF32 file")
    (_, machine, _, entry, phoff, shoff, _, _, phentsize, phnum,
     shentsize, shnum, _) = struct.unpack_from("<HHIIIIIHHHHHH", image, 16)
    if machine != EM_RISCV:
        raise ElfError(f"{path}: machine {machine} is not RISC-V")

    segments = []
    for index in range(phnum):
        (kind, offset, vaddr, _, filesz, memsz, _, _) = struct.unpack_from(
            "<IIIIIIII", image, phoff + index * phentsize)
        if kind != PT_LOAD or memsz == 0:
            continue
        mem.write(vaddr, image[offset:offset + filesz] + bytes(memsz - filesz))
        segments.append((vaddr, memsz))

    symbols = {}
    sections = [struct.unpack_from("<IIIIIIIIII", image, shoff + index * shentsize)
                for index in range(shnum)]
    for section in sections:
        if section[1] != SHT_SYMTAB:
            continue
        strtab = sections[section[6]]
        for position in range(section[4], section[4] + section[5], 16):
            name, value, _, _, _, _ = struct.unpack_from("<IIIBBH", image, position)
            if name:
                start = strtab[4] + name
                symbols[image[start:image.index(b"\0", start)].decode()] = value
    return ElfImage(entry, segments, symbols)
