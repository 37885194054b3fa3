#!/usr/bin/env python3
import argparse
import struct
import subprocess
import sys

from unicorn import UC_ARCH_RISCV, UC_HOOK_CODE, UC_HOOK_INTR, UC_HOOK_MEM_READ
from unicorn import UC_HOOK_MEM_WRITE, UC_MEM_WRITE, UC_MODE_RISCV64, Uc, UcError
from unicorn import riscv_const as rv

RAM_BASE = 0x80000000
RAM_SIZE = 1 << 20
PRIV = 3
NAN_BOX = 0xFFFFFFFF00000000
CANONICAL_NAN_S = 0xFFFFFFFF7FC00000

CSR_NAMES = {0x001: 'fflags', 0x002: 'frm', 0x003: 'fcsr', 0x300: 'mstatus', 0x304: 'mie',
             0x305: 'mtvec', 0x340: 'mscratch', 0x341: 'mepc', 0x342: 'mcause', 0x343: 'mtval'}
CSR_REGS = {num: getattr(rv, 'UC_RISCV_REG_' + name.upper()) for num, name in CSR_NAMES.items()}
TRAP_NAMES = {2: 'illegal_instruction', 3: 'breakpoint', 8: 'user_ecall', 11: 'machine_ecall'}
EBREAK = (0x00100073, 0x9002)
MRET = 0x30200073


def xreg(n):
    return rv.UC_RISCV_REG_X0 + n


def freg(n):
    return rv.UC_RISCV_REG_F0 + n


def dest16(insn):
    quadrant, funct3 = insn & 3, insn >> 13
    rd, rd_short = (insn >> 7) & 31, 8 + ((insn >> 2) & 7)
    if quadrant == 0:
        return {0: ('x', rd_short), 1: ('f', rd_short, False), 2: ('x', rd_short),
                3: ('x', rd_short)}.get(funct3)
    if quadrant == 1:
        if funct3 < 4:
            return ('x', rd)
        return ('x', 8 + ((insn >> 7) & 7)) if funct3 == 4 else None
    if funct3 in (0, 2, 3):
        return ('x', rd)
    if funct3 == 1:
        return ('f', rd, False)
    if funct3 == 4:
        if (insn >> 2) & 31:
            return ('x', rd)
        if (insn >> 12) & 1 and rd:
            return ('x', 1)
    return None


def dest(insn):
    if insn & 3 != 3:
        return dest16(insn)
    opcode, rd, funct3, funct7 = insn & 0x7F, (insn >> 7) & 31, (insn >> 12) & 7, insn >> 25
    if opcode in (0x37, 0x17, 0x6F, 0x67, 0x03, 0x13, 0x1B, 0x33, 0x3B) or (opcode == 0x73 and funct3):
        return ('x', rd)
    if opcode == 0x07:
        return ('f', rd, funct3 == 2)
    if opcode in (0x43, 0x47, 0x4B, 0x4F):
        return ('f', rd, funct7 & 3 == 0)
    if opcode == 0x53:
        if funct7 >> 2 in (0x14, 0x18, 0x1C):
            return ('x', rd)
        return ('f', rd, funct7 & 3 == 0)
    return None


def single_sources(insn):
    opcode, funct7 = insn & 0x7F, insn >> 25
    rs1, rs2 = (insn >> 15) & 31, (insn >> 20) & 31
    if opcode in (0x43, 0x47, 0x4B, 0x4F):
        return (rs1, rs2, insn >> 27) if funct7 & 3 == 0 else ()
    if opcode != 0x53:
        return ()
    funct5, fmt = funct7 >> 2, funct7 & 3
    if funct5 == 0x08:
        return (rs1,) if rs2 == 0 else ()
    if fmt:
        return ()
    if funct5 in (0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x14):
        return (rs1, rs2)
    if funct5 in (0x0B, 0x18) or (funct5 == 0x1C and (insn >> 12) & 7 == 1):
        return (rs1,)
    return ()


def is_nan(bits, single):
    if single:
        return bits >> 32 != 0xFFFFFFFF or bits & 0x7FFFFFFF > 0x7F800000
    return bits & 0x7FFFFFFFFFFFFFFF > 0x7FF0000000000000


def csr_written(insn):
    if insn & 0x7F != 0x73 or not (insn >> 12) & 3:
        return None
    if (insn >> 12) & 3 != 1 and not (insn >> 15) & 31:
        return None
    return insn >> 20 if insn >> 20 in CSR_NAMES else None


class Iss:
    def __init__(self, elf, out):
        self.out = out
        self.pending = None
        self.exit_code = None
        self.uc = Uc(UC_ARCH_RISCV, UC_MODE_RISCV64)
        self.uc.mem_map(RAM_BASE, RAM_SIZE)
        self.entry = self.load(elf)
        symbols = subprocess.run(['riscv64-unknown-elf-nm', elf], check=True,
                                 capture_output=True, text=True).stdout.split()
        self.tohost = int(symbols[symbols.index('tohost') - 2], 16)
        self.uc.hook_add(UC_HOOK_CODE, self.on_code)
        self.uc.hook_add(UC_HOOK_INTR, self.on_trap)
        self.uc.hook_add(UC_HOOK_MEM_READ | UC_HOOK_MEM_WRITE, self.on_mem)

    def load(self, elf):
        image = open(elf, 'rb').read()
        entry, phoff = struct.unpack_from('<QQ', image, 24)
        phentsize, phnum = struct.unpack_from('<HH', image, 54)
        for index in range(phnum):
            kind, _, offset, _, paddr, filesz, _ = struct.unpack_from(
                '<IIQQQQQ', image, phoff + index * phentsize)
            if kind == 1 and filesz:
                self.uc.mem_write(paddr, image[offset:offset + filesz])
        return entry

    def run(self, limit):
        try:
            self.uc.emu_start(self.entry, 0, count=limit)
        except UcError as error:
            pc = self.uc.reg_read(rv.UC_RISCV_REG_PC)
            sys.exit(f'gw_iss_log: {error} near pc 0x{pc:x}')
        self.retire()
        if self.exit_code is None:
            sys.exit(f'gw_iss_log: no write to tohost within {limit} instructions')
        return self.exit_code

    def on_code(self, uc, pc, size, _):
        self.retire()
        if self.exit_code is not None:
            uc.emu_stop()
            return
        insn = int.from_bytes(uc.mem_read(pc, size), 'little')
        if insn in EBREAK:
            self.take_trap(3, pc, pc)
            return

        # unicorn ignores the nan-box of single inputs, so unboxed ones are swapped
        # for the canonical nan while the instruction runs and restored after it
        saved = []
        for source in set(single_sources(insn)):
            value = uc.reg_read(freg(source))
            if value >> 32 != 0xFFFFFFFF:
                saved.append((source, value))
                uc.reg_write(freg(source), CANONICAL_NAN_S)
        self.pending = dict(pc=pc, size=size, insn=insn, dest=dest(insn), saved=saved,
                            loads=[], stores=[], minmax=None)

        # unicorn returns a nan from fmin and fmax when one input is signaling,
        # where the F extension returns the other input
        if insn & 0xF800007F == 0x28000053:
            single = insn >> 25 & 3 == 0
            pair = [uc.reg_read(freg(insn >> shift & 31)) for shift in (15, 20)]
            nans = [is_nan(value, single) for value in pair]
            if nans.count(True) == 1:
                self.pending['minmax'] = pair[nans.index(False)]

    def on_mem(self, uc, access, address, size, value, _):
        if self.pending is None:
            return
        if access == UC_MEM_WRITE:
            self.pending['stores'].append((address, size, value & ((1 << (8 * size)) - 1)))
        else:
            self.pending['loads'].append(address)

    def on_trap(self, uc, number, _):
        # unicorn leaves the pc 4 past the trapping instruction, whatever its size
        epc = uc.reg_read(rv.UC_RISCV_REG_PC) - 4
        if self.pending is not None and self.pending['pc'] == epc:
            for source, value in self.pending['saved']:
                uc.reg_write(freg(source), value)
            self.pending = None
        else:
            self.retire()
        if number == 8:
            self.take_trap(8 + PRIV, epc, None)
        elif number == 2:
            half = int.from_bytes(uc.mem_read(epc, 2), 'little')
            self.take_trap(2, epc, int.from_bytes(uc.mem_read(epc, 4 if half & 3 == 3 else 2), 'little'))
        else:
            sys.exit(f'gw_iss_log: unsupported exception {number} at 0x{epc:x}')

    def take_trap(self, cause, epc, tval):
        self.out.write(f'core   0: exception trap_{TRAP_NAMES[cause]}, epc 0x{epc:016x}\n')
        if tval is not None:
            self.out.write(f'core   0:           tval 0x{tval:016x}\n')
        uc = self.uc
        status = uc.reg_read(rv.UC_RISCV_REG_MSTATUS)
        status = (status & ~0x1888) | ((status >> 3 & 1) << 7) | (PRIV << 11)
        uc.reg_write(rv.UC_RISCV_REG_MSTATUS, status)
        uc.reg_write(rv.UC_RISCV_REG_MEPC, epc)
        uc.reg_write(rv.UC_RISCV_REG_MCAUSE, cause)
        uc.reg_write(rv.UC_RISCV_REG_MTVAL, tval or 0)
        uc.reg_write(rv.UC_RISCV_REG_PC, uc.reg_read(rv.UC_RISCV_REG_MTVEC) & ~3)

    def retire(self):
        insn = self.pending
        if insn is None:
            return
        self.pending = None
        uc = self.uc
        fields = [f'core   0: {PRIV} 0x{insn["pc"]:016x} (0x{insn["insn"]:0{2 * insn["size"]}x})']
        target = insn['dest']
        for source, value in insn['saved']:
            if target is None or target[:2] != ('f', source):
                uc.reg_write(freg(source), value)
        if target and target[0] == 'x' and target[1]:
            fields.append(f'x{target[1]:<2} 0x{uc.reg_read(xreg(target[1])):016x}')
        elif target and target[0] == 'f':
            value = uc.reg_read(freg(target[1]))
            if insn['minmax'] is not None:
                value = insn['minmax']
                uc.reg_write(freg(target[1]), value)
            if target[2] and value >> 32 != 0xFFFFFFFF:
                value = NAN_BOX | (value & 0xFFFFFFFF)
                uc.reg_write(freg(target[1]), value)
            fields.append(f'f{target[1]:<2} 0x{value:016x}')
        csr = 0x300 if insn['insn'] == MRET else csr_written(insn['insn'])
        if csr is not None:
            fields.append(f'c{csr}_{CSR_NAMES[csr]} 0x{uc.reg_read(CSR_REGS[csr]):016x}')
        fields += [f'mem 0x{address:016x}' for address in insn['loads']]
        fields += [f'mem 0x{address:016x} 0x{value:0{2 * size}x}' for address, size, value in insn['stores']]
        self.out.write(' '.join(fields) + '\n')
        for address, _, value in insn['stores']:
            if address == self.tohost:
                self.exit_code = value >> 1


def main():
    parser = argparse.ArgumentParser(description='run a bare-metal RV64GC ELF and write a commit log')
    parser.add_argument('elf')
    parser.add_argument('log')
    parser.add_argument('--limit', type=int, default=5_000_000, help='instruction limit')
    args = parser.parse_args()
    with open(args.log, 'w') as out:
        code = Iss(args.elf, out).run(args.limit)
    if code:
        sys.exit(f'gw_iss_log: {args.elf} exited with code {code}')


if __name__ == '__main__':
    main()
