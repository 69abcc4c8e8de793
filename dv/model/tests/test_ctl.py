# ============================================================================
# test_ctl.py  Controller model against hand-computed results
# ============================================================================

import os
import sys
import unittest

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mbp_model import iss  # noqa: E402
from mbp_model.ctl_timing import Controller, ModelError  # noqa: E402
from mbp_model.scenario import FaultWindow, Job, Level, Scenario  # noqa: E402
from rv32 import (  # noqa: E402
    EBREAK,
    ECALL,
    MRET,
    NOP,
    WFI,
    auipc,
    branch,
    csr,
    end_sequence,
    jal,
    jalr,
    li,
    load,
    lui,
    op,
    opi,
    shift,
    store,
    vector,
)

HANDLER = 0x100
DTCM = 0x1_0000


def image(*pieces):
    """Place (address, words) pieces into one ITCM image."""
    words = []
    for address, block in pieces:
        index = address // 4
        if len(words) < index:
            words.extend([0] * (index - len(words)))
        for offset, word in enumerate(block):
            if index + offset < len(words):
                words[index + offset] = word
            else:
                words.append(word)
    return words


def run(words, scenario=None, data=b""):
    controller = Controller(words, data, scenario or Scenario())
    controller.run()
    return controller


def handler_setup():
    return li("t0", HANDLER) + [csr("csrrw", 0, iss.CSR_MTVEC, "t0")]


def cycles(controller):
    return {commit.pc: commit.cycle for commit in controller.commits}


def loop_setup(index, start, end, count):
    base = 0x7C0 + 4 * index
    return li("t0", start) + [csr("csrrw", 0, base, "t0")] + li("t0", end) + [csr("csrrw", 0, base + 1, "t0")] + li(
        "t0", count
    ) + [csr("csrrw", 0, base + 2, "t0")]


# ============================================================================
# Architectural results
# ============================================================================


class Arithmetic(unittest.TestCase):
    def test_integer_ops(self):
        body = li("a0", 0x8000_0001) + li("a1", 3)
        body += [
            op("add", "s0", "a0", "a1"),
            op("sub", "s1", "a1", "a0"),
            op("sll", "s2", "a1", "a1"),
            op("slt", "s3", "a0", "a1"),
            op("sltu", "a2", "a0", "a1"),
            op("sra", "a3", "a0", "a1"),
            op("srl", "a4", "a0", "a1"),
            op("xor", "a5", "a0", "a1"),
            shift("srai", "a6", "a0", 31),
            opi("sltiu", "a7", "a1", -1),
            auipc("t3", 1),
        ]
        controller = run(body + end_sequence())
        x = controller.hart.x
        self.assertEqual(x[8], 0x8000_0004)
        self.assertEqual(x[9], 0x8000_0002)
        self.assertEqual(x[18], 24)
        self.assertEqual(x[19], 1)
        self.assertEqual(x[12], 0)
        self.assertEqual(x[13], 0xF000_0000)
        self.assertEqual(x[14], 0x1000_0000)
        self.assertEqual(x[15], 0x8000_0002)
        self.assertEqual(x[16], 0xFFFF_FFFF)
        self.assertEqual(x[17], 1)
        self.assertEqual(x[28], 4 * 13 + 0x1000)

    def test_multiply_and_divide_edges(self):
        body = li("a0", 0x8000_0000) + li("a1", 0xFFFF_FFFF) + li("a2", 7)
        body += [
            op("mul", "s0", "a1", "a1"),
            op("mulh", "s1", "a0", "a0"),
            op("mulhsu", "s2", "a1", "a1"),
            op("mulhu", "s3", "a1", "a1"),
            op("div", "t3", "a0", "a1"),
            op("rem", "t4", "a0", "a1"),
            op("div", "tp", "a2", "zero"),
            op("rem", "a3", "a2", "zero"),
            op("divu", "a4", "a2", "zero"),
            op("remu", "a5", "a2", "zero"),
            op("div", "a6", "a1", "a2"),
            op("rem", "a7", "a1", "a2"),
        ]
        controller = run(body + end_sequence())
        x = controller.hart.x
        self.assertEqual(x[8], 1)
        self.assertEqual(x[9], 0x4000_0000)
        self.assertEqual(x[18], 0xFFFF_FFFF)
        self.assertEqual(x[19], 0xFFFF_FFFE)
        self.assertEqual(x[28], 0x8000_0000)
        self.assertEqual(x[29], 0)
        self.assertEqual(x[4], 0xFFFF_FFFF)
        self.assertEqual(x[13], 7)
        self.assertEqual(x[14], 0xFFFF_FFFF)
        self.assertEqual(x[15], 7)
        self.assertEqual(x[16], 0)
        self.assertEqual(x[17], 0xFFFF_FFFF)

    def test_byte_and_halfword_access(self):
        body = li("t0", DTCM) + li("t1", 0x1234_80F0)
        body += [
            store("sw", "t1", "t0", 0),
            load("lb", "s0", "t0", 0),
            load("lbu", "s1", "t0", 0),
            load("lh", "s2", "t0", 0),
            load("lhu", "s3", "t0", 2),
            store("sb", "t1", "t0", 5),
            load("lw", "a2", "t0", 4),
        ]
        controller = run(body + end_sequence())
        x = controller.hart.x
        self.assertEqual(x[8], 0xFFFF_FFF0)
        self.assertEqual(x[9], 0xF0)
        self.assertEqual(x[18], 0xFFFF_80F0)
        self.assertEqual(x[19], 0x1234)
        self.assertEqual(x[12], 0xF000)

    def test_register_read_values(self):
        scenario = Scenario(register_reads={0x2_4000: [5, 6]})
        body = li("t0", 0x2_4000) + [load("lw", "s0", "t0", 0), load("lw", "s1", "t0", 0), load("lw", "s2", "t0", 0)]
        body += li("t1", 0x2_0000) + [load("lw", "s3", "t1", 0)]
        controller = run(body + end_sequence(), scenario)
        self.assertEqual(controller.hart.x[8:10], [5, 6])
        self.assertEqual(controller.hart.x[18], 6)
        self.assertEqual(controller.hart.x[19], 0x4D42_5001)


    def test_attached_page_device(self):
        class Mailbox(iss.RegisterDevice):
            def __init__(self):
                self.stores = []

            def read(self, address, cycle):
                return address == 0x2_8004, 0x55

            def write(self, address, value, cycle):
                self.stores.append((address, value, cycle))
                return True

        mailbox = Mailbox()
        device = iss.SpecRegisters()
        device.attach(8, mailbox)
        body = li("t0", 0x2_8004) + [load("lw", "s0", "t0", 0)]
        controller = Controller(body + end_sequence(), b"", Scenario(), device=device)
        controller.run()
        self.assertEqual(controller.hart.x[8], 0x55)
        self.assertEqual(mailbox.stores, [(iss.MBX_C2H_MSG0_ADDR, 1, 10)])


# ============================================================================
# CSRs and traps
# ============================================================================


class Traps(unittest.TestCase):
    def trap_of(self, body, scenario=None):
        handler = [
            csr("csrrs", "s0", iss.CSR_MCAUSE, 0),
            csr("csrrs", "s1", iss.CSR_MEPC, 0),
            csr("csrrs", "s2", iss.CSR_MTVAL, 0),
        ] + end_sequence()
        controller = run(image((0, handler_setup() + body), (HANDLER, handler)), scenario)
        x = controller.hart.x
        return x[8], x[9], x[18], controller

    def test_exception_causes(self):
        start = len(handler_setup()) * 4
        cases = [
            ([ECALL], (11, start, 0)),
            ([EBREAK], (3, start, start)),
            ([0xFFFF_FFFF], (2, start, 0xFFFF_FFFF)),
            ([csr("csrrw", 0, iss.CSR_MISA, "t0")], (2, start, csr("csrrw", 0, iss.CSR_MISA, "t0"))),
            ([csr("csrrs", "a0", 0x7C3, 0)], (2, start, csr("csrrs", "a0", 0x7C3, 0))),
            ([load("lw", "a0", "zero", 16)], (5, start, 16)),
            ([load("lw", "a0", "t0", 2)], (4, start, HANDLER + 2)),
        ]
        for body, expected in cases:
            with self.subTest(insn=f"{body[0]:08x}"):
                self.assertEqual(self.trap_of(body)[:3], expected)

    def test_address_map_faults(self):
        start = (len(handler_setup()) + 2) * 4
        cases = [
            (0x2_0001, load("lb", "a0", "a1", 0), 5),
            (0x2_0002, load("lh", "a0", "a1", 0), 5),
            (0x2_0002, load("lw", "a0", "a1", 0), 4),
            (0x1_2000, load("lw", "a0", "a1", 0), 5),
            (0x3_0000, load("lw", "a0", "a1", 0), 5),
            (0x2_9000, load("lw", "a0", "a1", 0), 5),
            (0x2_0014, load("lw", "a0", "a1", 0), 5),
            (0x2_0008, store("sw", "zero", "a1", 0), 7),
            (0x0_0000, store("sw", "zero", "a1", 0), 7),
            (0x4_0000, store("sw", "zero", "a1", 0), 7),
        ]
        for address, insn, cause in cases:
            with self.subTest(address=hex(address)):
                body = li("a1", address)
                body = body + [NOP] * (2 - len(body)) + [insn]
                self.assertEqual(self.trap_of(body)[:3], (cause, start, address))

    def test_branch_to_misaligned_and_unmapped_target(self):
        start = len(handler_setup()) * 4
        mcause, mepc, mtval, _ = self.trap_of([branch("beq", 0, 0, 6)])
        self.assertEqual((mcause, mepc, mtval), (0, start, start + 6))
        body = li("a0", 0x1_0000) + [jalr(0, "a0", 0)]
        mcause, mepc, mtval, _ = self.trap_of(body)
        self.assertEqual((mcause, mepc, mtval), (1, 0x1_0000, 0x1_0000))

    def test_mstatus_and_mret(self):
        body = [
            csr("csrrsi", 0, iss.CSR_MSTATUS, 8),
            csr("csrrs", "s3", iss.CSR_MSTATUS, 0),
            ECALL,
        ]
        handler = [
            csr("csrrs", "a2", iss.CSR_MSTATUS, 0),
            csr("csrrs", "t0", iss.CSR_MEPC, 0),
            opi("addi", "t0", "t0", 4),
            csr("csrrw", 0, iss.CSR_MEPC, "t0"),
            MRET,
        ]
        tail = [csr("csrrs", "a3", iss.CSR_MSTATUS, 0)] + end_sequence()
        controller = run(image((0, handler_setup() + body + tail), (HANDLER, handler)))
        x = controller.hart.x
        self.assertEqual(x[19], 0x1808)
        self.assertEqual(x[12], 0x1880)
        self.assertEqual(x[13], 0x1888)


# ============================================================================
# Hardware loops
# ============================================================================


class HardwareLoops(unittest.TestCase):
    def test_single_loop_has_no_overhead(self):
        setup = loop_setup(0, 0x20, 0x24, 3)
        body = [opi("addi", "s0", 0, 0), opi("addi", "s1", 0, 0), opi("addi", "s0", "s0", 1), opi("addi", "s1", "s1", 2)]
        controller = run(setup + body + end_sequence())
        self.assertEqual((controller.hart.x[8], controller.hart.x[9]), (3, 6))
        loop_cycles = [commit.cycle for commit in controller.commits if 0x20 <= commit.pc <= 0x24]
        self.assertEqual(loop_cycles, list(range(13, 19)))
        self.assertEqual(controller.hart.loops[0].count, 0)

    def test_nested_loops_sharing_an_end(self):
        inner = loop_setup(0, 0x60, 0x60, 2)
        program = image(
            (0, loop_setup(1, 0x40, 0x60, 3) + [opi("addi", "s0", 0, 0), jal(0, 0x40 - 0x1C)]),
            (0x40, inner + [NOP, NOP]),
            (0x60, [opi("addi", "s0", "s0", 1)] + end_sequence()),
        )
        controller = run(program)
        self.assertEqual(controller.hart.x[8], 6)
        self.assertEqual(controller.hart.loops[1].count, 0)

    def test_taken_branch_at_loop_end_keeps_count(self):
        setup = loop_setup(0, 0x20, 0x24, 3)
        body = [opi("addi", "s0", 0, 0), NOP, opi("addi", "s0", "s0", 1), branch("beq", 0, 0, 8)]
        controller = run(setup + body + [NOP, NOP] + end_sequence())
        self.assertEqual(controller.hart.x[8], 1)
        self.assertEqual(controller.hart.loops[0].count, 3)

    def test_loop_address_bits(self):
        body = li("t0", -1)
        for number, rd in ((0x7C0, "a0"), (0x7C1, "a1"), (0x7C2, "a2")):
            body += [csr("csrrw", 0, number, "t0"), csr("csrrs", rd, number, 0)]
        body += [csr("csrrw", 0, 0x7C2, 0)]
        controller = run(body + end_sequence())
        self.assertEqual(controller.hart.x[10:13], [0xFFFC, 0xFFFC, 0xFFFF_FFFF])

    def test_late_loop_write_is_reported(self):
        setup = loop_setup(0, 0x1C, 0x1C, 3)
        with self.assertRaises(iss.ProgramError):
            run(setup + [opi("addi", "s0", 0, 1)] + end_sequence())

    def test_read_before_write_is_reported(self):
        with self.assertRaises(iss.ProgramError):
            run([opi("addi", "s0", "s1", 1)] + end_sequence())


# ============================================================================
# Timing
# ============================================================================


class Timing(unittest.TestCase):
    def test_first_instruction_and_load_use(self):
        body = [
            lui("t0", 0x10),
            opi("addi", "t1", 0, 42),
            store("sw", "t1", "t0", 0),
            load("lw", "t2", "t0", 0),
            opi("addi", "t3", "t2", 1),
            load("lw", "t4", "t0", 0),
            NOP,
            opi("addi", "t5", "t4", 1),
        ]
        controller = run(body + end_sequence())
        self.assertEqual([commit.cycle for commit in controller.commits[:8]], [5, 6, 7, 8, 10, 11, 12, 13])
        self.assertEqual(controller.end_cycle, 17)

    def test_register_load_use(self):
        body = [
            lui("t0", 0x20),
            load("lw", "t1", "t0", 0),
            opi("addi", "t2", "t1", 1),
            load("lw", "t3", "t0", 0),
            NOP,
            opi("addi", "t4", "t3", 1),
            load("lw", "t5", "t0", 0),
            NOP,
            NOP,
            opi("addi", "t6", "t5", 1),
            load("lw", "a0", "t0", 0),
            lui("a0", 1),
            opi("addi", "a1", "a0", 1),
        ]
        controller = run(body + end_sequence())
        self.assertEqual(
            [commit.cycle for commit in controller.commits[:13]], [5, 6, 9, 10, 11, 13, 14, 15, 16, 17, 18, 19, 20]
        )
        self.assertEqual(controller.hart.x[7], 0x4D42_5002)

    def test_dtcm_load_to_branch_and_jalr(self):
        body = [
            lui("t0", 0x10),
            opi("addi", "t1", 0, 0x3C),
            store("sw", "t1", "t0", 0),
            load("lw", "t2", "t0", 0),
            branch("beq", "t2", 0, 8),
            load("lw", "t3", "t0", 0),
            NOP,
            branch("bne", "t3", 0, 8),
            NOP,
            load("lw", "t4", "t0", 0),
            opi("addi", "t4", 0, 0x30),
            jalr(0, "t4", 4),
            NOP,
            load("lw", "t5", "t0", 0),
            jalr(0, "t5", 0),
            opi("addi", "t6", "t5", 1),
        ]
        controller = run(body + end_sequence())
        got = cycles(controller)
        self.assertEqual(got[0x10], 11)
        self.assertEqual(got[0x14], 12)
        self.assertEqual(got[0x1C], 15)
        self.assertEqual(got[0x24], 18)
        self.assertEqual(got[0x2C], 20)
        self.assertEqual(got[0x34], 23)
        self.assertEqual(got[0x38], 26)
        self.assertEqual(got[0x3C], 29)
        self.assertNotIn(0x20, got)
        self.assertNotIn(0x30, got)

    def test_lui_after_load_has_no_hazard(self):
        body = [lui("t0", 0x10), load("lw", "t1", "t0", 0), lui("t2", 6 << 3)]
        controller = run(body + end_sequence())
        self.assertEqual(cycles(controller)[8], 7)

    def test_branches_jumps_and_multiply(self):
        body = [
            opi("addi", "t0", 0, 1),
            branch("beq", "t0", 0, 8),
            branch("bne", "t0", 0, 8),
            NOP,
            op("mul", "t1", "t0", "t0"),
            op("add", "t2", "t1", "t0"),
            jal("ra", 8),
            NOP,
            op("div", "t3", "t2", "t0"),
            op("add", "t4", "t3", "t3"),
        ]
        controller = run(body + end_sequence())
        got = cycles(controller)
        self.assertEqual(got[0x04], 6)
        self.assertEqual(got[0x08], 7)
        self.assertEqual(got[0x10], 10)
        self.assertEqual(got[0x14], 12)
        self.assertEqual(got[0x18], 13)
        self.assertEqual(got[0x20], 16 + 33)
        self.assertEqual(got[0x24], 50)

    def test_exception_handler_timing(self):
        program = image((0, handler_setup() + [ECALL]), (HANDLER, [NOP] + end_sequence()))
        controller = run(program)
        self.assertEqual(cycles(controller)[HANDLER], 5 + 4 + 2)

    def test_interrupt_on_instruction_in_execute(self):
        setup = handler_setup() + li("t1", iss.MIE_MEIE) + [
            csr("csrrw", 0, iss.CSR_MIE, "t1"),
            csr("csrrsi", 0, iss.CSR_MSTATUS, 8),
        ]
        body = setup + [NOP] * 30
        handler = [csr("csrrs", "a0", iss.CSR_MEPC, 0), csr("csrrs", "a1", iss.CSR_MCAUSE, 0)] + end_sequence()
        scenario = Scenario(irq_ext=Level([(20, 1)]))
        controller = run(image((0, body), (HANDLER, handler)), scenario)
        self.assertEqual(controller.hart.x[10], 4 * (20 - 3))
        self.assertEqual(controller.hart.x[11], iss.INT_EXTERNAL)
        self.assertEqual(cycles(controller)[HANDLER], 24 + 2)

    def test_divide_completes_before_interrupt(self):
        setup = handler_setup() + li("t1", iss.MIE_MEIE) + [
            csr("csrrw", 0, iss.CSR_MIE, "t1"),
            csr("csrrsi", 0, iss.CSR_MSTATUS, 8),
        ]
        body = setup + [op("div", "s0", "t1", "t1"), NOP]
        handler = [csr("csrrs", "a0", iss.CSR_MEPC, 0)] + end_sequence()
        scenario = Scenario(irq_ext=Level([(10, 1)]))
        controller = run(image((0, body), (HANDLER, handler)), scenario)
        self.assertEqual(controller.hart.x[10], 0x1C)
        self.assertEqual(cycles(controller)[HANDLER], 9 + 34 + 4 + 2)

    def test_divide_completes_before_interrupt_in_its_first_cycle(self):
        setup = handler_setup() + li("t1", iss.MIE_MEIE) + [
            csr("csrrw", 0, iss.CSR_MIE, "t1"),
            csr("csrrsi", 0, iss.CSR_MSTATUS, 8),
        ]
        body = setup + [op("div", "s0", "t1", "t1"), NOP]
        handler = [csr("csrrs", "a0", iss.CSR_MEPC, 0)] + end_sequence()
        scenario = Scenario(irq_ext=Level([(9, 1)]))
        controller = run(image((0, body), (HANDLER, handler)), scenario)
        self.assertEqual(cycles(controller)[0x18], 9 + 33 + 2)
        self.assertEqual(controller.hart.x[10], 0x1C)
        self.assertEqual(cycles(controller)[HANDLER], 9 + 34 + 4 + 2)

    def test_job_start_on_time_and_late(self):
        for due, execute in ((30, 33), (3, 9)):
            with self.subTest(due=due):
                body = [NOP, NOP, WFI]
                entry = [csr("csrrs", "a0", iss.CSR_MCYCLE, 0)] + end_sequence()
                scenario = Scenario(jobs=[Job(due, 0x200)])
                controller = run(image((0, body), (0x200, entry)), scenario)
                self.assertEqual(cycles(controller)[0x200], execute + 2)
                self.assertEqual(controller.hart.x[10], execute)

    def test_interrupt_during_wait(self):
        setup = handler_setup() + li("t1", iss.MIE_MEIE) + [
            csr("csrrw", 0, iss.CSR_MIE, "t1"),
            csr("csrrsi", 0, iss.CSR_MSTATUS, 8),
        ]
        handler = [csr("csrrs", "a0", iss.CSR_MEPC, 0)] + end_sequence()
        scenario = Scenario(irq_ext=Level([(40, 1)]))
        controller = run(image((0, setup + [WFI]), (HANDLER, handler)), scenario)
        self.assertEqual(controller.hart.x[10], 0x1C)
        self.assertEqual(cycles(controller)[HANDLER], 46)

    def test_wait_ends_without_trap_while_mie_clear(self):
        setup = handler_setup() + li("t1", iss.MIE_MEIE | iss.MIE_ALU_FAULT) + [csr("csrrw", 0, iss.CSR_MIE, "t1")]
        after = [csr("csrrs", "a0", iss.CSR_MCYCLE, 0), csr("csrrs", "a1", iss.CSR_MCAUSE, 0)] + end_sequence()
        program = image((0, setup + [WFI] + after), (HANDLER, end_sequence()))
        follow = 4 * len(setup) + 4
        cases = (
            ("external", Scenario(irq_ext=Level([(40, 1)])), 44),
            ("pending at the WFI", Scenario(irq_ext=Level([(2, 1)])), 3 + len(setup) + 5),
            ("cluster fault", Scenario(faults={"alu": [FaultWindow(40)]}), 44),
        )
        for name, scenario, execute in cases:
            with self.subTest(name):
                controller = run(program, scenario)
                self.assertEqual(cycles(controller)[follow], execute + 2)
                self.assertEqual(controller.hart.x[10], execute)
                self.assertEqual(controller.hart.x[11], 0)
                self.assertEqual(len(controller.resumes), 1)

    def test_job_start_wins_over_resume(self):
        setup = li("t1", iss.MIE_MEIE) + [csr("csrrw", 0, iss.CSR_MIE, "t1")]
        entry = [csr("csrrs", "a0", iss.CSR_MCYCLE, 0)] + end_sequence()
        scenario = Scenario(jobs=[Job(40, 0x200)], irq_ext=Level([(40, 1)]))
        controller = run(image((0, setup + [WFI]), (0x200, entry)), scenario)
        self.assertEqual(controller.hart.x[10], 43)
        self.assertEqual(controller.resumes, [])

    def test_full_queue_wait(self):
        setup = li("a0", 16)
        body = setup + [vector("mac", 0, 5, 0, "a0", 0)] * 6
        scenario = Scenario(queues={"mac": {"op_cycles": 10}})
        controller = run(body + end_sequence(), scenario)
        pushes = [entry.cycle for entry in controller.pushes]
        self.assertEqual(pushes, [4, 5, 6, 7, 8, 16])
        self.assertEqual(cycles(controller)[0x18], 18)

    def test_fault_during_wait_traps(self):
        body = handler_setup() + li("a0", 16) + [vector("mac", 0, 5, 0, "a0", 0)] * 6
        handler = [csr("csrrs", "a1", iss.CSR_MCAUSE, 0), csr("csrrs", "a2", iss.CSR_MEPC, 0)] + end_sequence()
        scenario = Scenario(queues={"mac": {"op_cycles": 10}}, faults={"mac": [FaultWindow(12)]})
        controller = run(image((0, body), (HANDLER, handler)), scenario)
        self.assertEqual(controller.hart.x[11], 2)
        self.assertEqual(controller.hart.x[12], 0x20)
        self.assertEqual(len(controller.pushes), 5)
        self.assertEqual(cycles(controller)[HANDLER], 12 + 4 + 2)

    def test_push_in_fault_cycle(self):
        body = handler_setup() + li("a0", 16) + [vector("alu", 0, 2, 2, "a0", 0)]
        handler = [
            csr("csrrs", "s0", iss.CSR_MCAUSE, 0),
            csr("csrrs", "s1", iss.CSR_MEPC, 0),
            csr("csrrs", "s2", iss.CSR_MTVAL, 0),
        ] + end_sequence()
        for level_set, dropped in ((7, True), (8, False)):
            with self.subTest(level_set=level_set):
                scenario = Scenario(faults={"alu": [FaultWindow(level_set)]})
                controller = run(image((0, body + end_sequence(7)), (HANDLER, handler)), scenario)
                self.assertEqual([entry.cycle for entry in controller.pushes], [6])
                self.assertIsNone(controller.pushes[0].start)
                if dropped:
                    self.assertEqual(controller.hart.x[8:10], [2, 0x0C])
                    self.assertEqual(controller.hart.x[18], body[-1])
                    self.assertNotIn(0x0C, cycles(controller))
                    self.assertEqual(cycles(controller)[HANDLER], 12)
                else:
                    self.assertEqual(cycles(controller)[0x0C], 8)
                    self.assertEqual(controller.end_value, 7)

    def test_dropped_push_at_loop_end_keeps_count(self):
        setup = handler_setup() + loop_setup(0, 0x28, 0x28, 3) + li("a0", 16) + [NOP]
        body = setup + [vector("alu", 0, 2, 2, "a0", 0)]
        handler = [csr("csrrs", "s0", 0x7C2, 0), csr("csrrs", "s1", iss.CSR_MEPC, 0)] + end_sequence()
        scenario = Scenario(faults={"alu": [FaultWindow(14)]})
        controller = run(image((0, body), (HANDLER, handler)), scenario)
        self.assertEqual(controller.pushes[0].cycle, 13)
        self.assertEqual(controller.hart.x[8:10], [3, 0x28])

    def test_job_entry_low_bits_ignored(self):
        entry = [csr("csrrs", "a0", iss.CSR_MCYCLE, 0)] + end_sequence()
        scenario = Scenario(jobs=[Job(30, 0x203)])
        controller = run(image((0, [NOP, NOP, WFI]), (0x200, entry)), scenario)
        self.assertEqual(cycles(controller)[0x200], 35)

    def test_word_level_illegal_never_waits(self):
        cases = [
            (csr("csrrw", 0, 0x7C3, "t1"), 14),
            (csr("csrrs", "t2", iss.CSR_MHARTID, "t1"), 14),
            (vector("alu", 3, 0, 0, "t1", 0), 14),
            (vector("alu", 0, 2, 0, "t1", 0), 14),
            (vector("mac", 0, 0, 4, "t1", 0), 14),
            (vector("alu", 0, 2, 2, "t1", 0), 15),
        ]
        for insn, handler_writeback in cases:
            with self.subTest(insn=f"{insn:08x}"):
                body = handler_setup() + li("t0", DTCM) + [load("lw", "t1", "t0", 0), insn]
                handler = [csr("csrrs", "s0", iss.CSR_MCAUSE, 0)] + end_sequence()
                controller = run(image((0, body), (HANDLER, handler)))
                self.assertEqual(controller.hart.x[8], 2)
                self.assertEqual(cycles(controller)[HANDLER], handler_writeback)

    def test_counter_writes(self):
        body = li("t1", 5) + [
            csr("csrrw", 0, iss.CSR_MCYCLEH, "t1"),
            csr("csrrs", "a0", iss.CSR_MCYCLEH, 0),
            csr("csrrs", "a1", iss.CSR_MCYCLE, 0),
        ]
        body += li("t1", -1) + [
            csr("csrrw", 0, iss.CSR_MCYCLE, "t1"),
            csr("csrrs", "a2", iss.CSR_MCYCLE, 0),
            csr("csrrs", "a3", iss.CSR_MCYCLEH, 0),
        ]
        controller = run(body + end_sequence())
        self.assertEqual(controller.hart.x[10:14], [5, 5, 0xFFFF_FFFF, 6])

    def test_vector_checks(self):
        illegal = [
            vector("alu", 2, 0, 0, "a0", 0),
            vector("alu", 1, 9, 0, "a0", 0),
            vector("alu", 1, 0, 1, "a0", 0),
            vector("mac", 1, 7, 0, "a0", 0),
            vector("alu", 0, 7, 0, "a0", 0),
            vector("alu", 0, 0, 2, "a0", 0),
            vector("alu", 0, 2, 4 | 2, "a0", 0),
            vector("mac", 0, 0, 4, "a0", 0),
            vector("mac", 0, 0, 0, "a0", "a1"),
            vector("alu", 0, 2, 2, "a2", 0),
        ]
        legal = [vector("alu", 0, 0, 4, "a0", 0), vector("mac", 0, 4, 0, "a0", "a1"), vector("alu", 1, 8, 0, "a0", 0)]
        for insn in illegal + legal:
            with self.subTest(insn=f"{insn:08x}"):
                body = handler_setup() + li("a0", 4096) + li("a1", 5) + li("a2", 4097) + [insn]
                handler = [csr("csrrs", "s0", iss.CSR_MCAUSE, 0)] + end_sequence()
                controller = run(image((0, body + end_sequence(7)), (HANDLER, handler)))
                self.assertEqual(controller.end_value, 1 if insn in illegal else 7)


class Limits(unittest.TestCase):
    def test_endless_program_is_an_error(self):
        scenario = Scenario(max_cycles=200)
        with self.assertRaises(ModelError):
            run([jal(0, 0)], scenario)


if __name__ == "__main__":
    unittest.main()
