#!/usr/bin/env python3
# ============================================================================
# mbp_calu_cases.py  Step records and expected results for the datapath
# ============================================================================

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "vseq"))
from mbp_alu_ref import Cluster  # noqa: E402
from mbp_vseq_cases import CASES, Program, random_memory, write_image  # noqa: E402

# The datapath testbench has no sequencer, so it takes the fault-free cases
NAMES = ["elem_ops", "corr_dumps", "despread_p4", "round_ties", "bcast", "acc_sat",
         "start_rule", "circ_wrap", "lengths"]
FIELDS = ["cycle", "pc", "op", "mode", "count", "first", "last", "clear", "use_b", "store",
          "dump", "dump_open", "dump_acc", "acc_en", "log_c", "shift", "code", "operand"]


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    os.makedirs(out_dir, exist_ok=True)
    builders = dict(CASES)
    with open(os.path.join(out_dir, "cases.txt"), "w") as listing:
        for number, name in enumerate(NAMES):
            rng = random.Random(seed * 7919 + number)
            memory = random_memory(rng)
            prog = Program()
            builders[name](rng, prog, memory)
            model = Cluster(memory)
            end = model.run(prog.items)
            write_image(os.path.join(out_dir, name + ".mem"), memory)
            write_image(os.path.join(out_dir, name + ".exp"), model.final_memory())
            stores = {}
            for cycle, bank, offset, value in model.stores:
                stores[cycle] = stores.get(cycle, 0) + 1
            with open(os.path.join(out_dir, name + ".steps"), "w") as handle:
                for step in model.steps:
                    handle.write("step " + " ".join("%x" % step[f] for f in FIELDS) + " " +
                                 " ".join("%x" % w for w in step["words"]) + "\n")
                for cycle in sorted(stores):
                    handle.write("store %x %x\n" % (cycle, stores[cycle]))
                handle.write("ovf %x\n" % model.final_ovf())
                handle.write("end %x\n" % end)
            listing.write(name + "\n")
            print("%-12s steps %5d stores %5d end %6d" % (name, len(model.steps), len(stores), end))


if __name__ == "__main__":
    main()
