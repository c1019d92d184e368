"""Stimulus and expected results of the gate-level sector test, written by the model for tb_gls_test."""

import argparse
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path[:0] = [str(ROOT / "dv" / "tests" / "top"), str(ROOT / "dv" / "model")]

from mtmodel import tlm  # noqa: E402
from mtmodel.code import default_code  # noqa: E402
from mtmodel.sector import GOOD  # noqa: E402
from stimulus import JointStimulus, Stimulus, reader_regs  # noqa: E402
from stream import START_BIT  # noqa: E402

# sectors in order: two of code A and one of code B in reader-0 mode, one of code A trained by
# the adaptation, then one of code A in joint mode
CODES = (tlm.CODE_A, tlm.CODE_A, tlm.CODE_B, tlm.CODE_A, tlm.CODE_A)
SECTORS = len(CODES)
READER0_SECTORS = 3
TRAINED_TAG = 3
SNR_DB = 12.0
JOINT_SNR_DB = 9.0

# adaptation of reader 0 at the reset step size
LMS_ON = 1 | tlm.LMS_MU_RESET << tlm.LMS_MU_LSB
LMS_OFF = tlm.LMS_MU_RESET << tlm.LMS_MU_LSB

# registers of the second reader
CAPS = 0x010
STAGING_NORMAL_READER1 = 0x200
ACTIVE_NORMAL_READER1 = 0x240

# cycles between the last push and the first start beat, past the 16 of the push setup
PUSH_LEAD = 24

# cycles without a transfer on any stream port before the testbench gives up
WATCHDOG_CYCLES = 150_000

# program of the register bus, one operation a line
OP_END = 0
OP_WRITE = 1
OP_READ = 2
OP_RANGE = 3
OP_IDLE = 4
OP_STREAM = 5
OP_QUIESCE = 6
OP_IRQ = 7
OP_RECORD = 8
OP_STATUS = 9

# STATUS fields compared exactly: queued jobs, held slots and the record flag
STATUS_EXACT_MASK = 0x01FF001F


class Program:
    """Bus operations, and the model run alongside them with nominal cycle numbers."""

    def __init__(self, model):
        self.model = model
        self.lines = []
        self.cycle = 16
        self.reads = 0

    def add(self, op, addr=0, data=0, mask=0, high=0, slverr=0):
        self.lines.append(op | (addr << 8) | (data << 24) | (mask << 56) | (high << 88) | (slverr << 120))

    def access(self, addr, write, data, rdata):
        self.cycle += 3
        access = tlm.register_access(addr)
        slverr = int(access is None or (write and access == tlm.RO) or (not write and access == tlm.WO))
        found = self.model.apb(self.cycle, addr, write, data, rdata, slverr)
        if found:
            raise ValueError(f"model refused its own access: {found}")
        return slverr

    def write(self, addr, data):
        slverr = self.access(addr, True, data, 0)
        self.add(OP_WRITE, addr, data, slverr=slverr)

    def read(self, addr):
        expected = self.model.read_value(addr)
        if expected is None:
            raise ValueError(f"the model gives no value for register 0x{addr:03X}")
        self.access(addr, False, 0, expected)
        self.add(OP_READ, addr, expected, tlm.MASK32)
        self.reads += 1

    def read_status(self, expected):
        """LMS_STATUS with no place taken, which the model checks before the line is kept."""
        self.access(tlm.LMS_STATUS, False, 0, expected)
        self.add(OP_READ, tlm.LMS_STATUS, expected, tlm.MASK32)
        self.reads += 1

    def idle(self, cycles):
        self.cycle += cycles
        self.add(OP_IDLE, data=cycles)


def sector_beats(items, rng):
    beats = []
    for item in items:
        for index, (data, flags) in enumerate(zip(item.data, item.flags)):
            start = index == 0 and item.start
            user = flags | (START_BIT if start else 0)
            tid = item.tag if index == 0 else rng.getrandbits(8)
            beats.append((data, user, tid, int(index == item.last_at)))
    return beats


def expected_packet(model, sector, cycle):
    result = model.result(sector)
    user = model.expected_tuser(sector)
    beats = sector.out_beats
    data = [int.from_bytes(result.dataword[tlm.BYTES_PER_BEAT * index:tlm.BYTES_PER_BEAT * (index + 1)], "little")
            for index in range(beats)]
    return tlm.Packet(data, [user] * beats, [tlm.KEEP_ALL] * beats, list(range(cycle, cycle + beats)))


def set_params(program, params, reader1=False):
    """Both blocks of the normal set when reader 1 takes part, then APPLY and the active set read back."""
    blocks = [(tlm.STAGING_NORMAL, tlm.ACTIVE_NORMAL, params.to_regs())]
    if reader1:
        blocks.append((STAGING_NORMAL_READER1, ACTIVE_NORMAL_READER1, reader_regs(params)))
    for staging, _, regs in blocks:
        for index, value in enumerate(regs):
            program.write(staging + 4 * index, value)
    program.write(tlm.APPLY, 1)
    for _, active, regs in blocks:
        for index in range(len(regs)):
            program.read(active + 4 * index)


def stream(program, model, beats, first, last, packets):
    """Beats first to last at the full rate, then every packet of their sectors and an idle block."""
    program.add(OP_STREAM, data=last)
    for data, user, tid, end in beats[first:last]:
        program.cycle += 1
        model.beat(program.cycle, data, user, tid, end)
    for sector in model.sectors:
        if sector.tag in packets:
            continue
        result = model.result(sector)
        if result.status != GOOD:
            raise ValueError(f"stimulus: tag {sector.tag} {result.status_name} in the model, expected GOOD")
        program.cycle += 2000
        packets[sector.tag] = expected_packet(model, sector, program.cycle)
        found = model.packet(packets[sector.tag])
        if found:
            raise ValueError(f"model refused its own packet: {found}")
    program.add(OP_QUIESCE, data=WATCHDOG_CYCLES, mask=len(packets))
    program.cycle += 64
    model.quiescent = True


def build(seed):
    rng = random.Random(seed)
    stim = Stimulus(seed, snr_db=SNR_DB)
    joint = JointStimulus(seed, snr_db=JOINT_SNR_DB)
    model = tlm.TopModel(code=default_code())
    program = Program(model)
    tags = list(range(SECTORS))

    # identity, parameters and jobs
    program.read(tlm.ID)
    program.read(CAPS)
    set_params(program, stim.params)
    for tag in tags:
        program.write(tlm.push_address(CODES[tag]), tag)
    program.idle(PUSH_LEAD)

    # sectors at the full rate, the last one in joint mode; packets are matched by tag
    items = [stim.sector(tag, code=CODES[tag]) for tag in tags[:TRAINED_TAG + 1]]
    items += [joint.sector(tag, code=CODES[tag]) for tag in tags[TRAINED_TAG + 1:]]
    beats = sector_beats(items, rng)
    packets = {}
    stream(program, model, beats, 0, READER0_SECTORS * tlm.SECTOR_BEATS, packets)

    # One sector is trained. LMS_STATUS is read once the update has had its full answer time, and the
    # adaptation is switched off again so that the joint sector only reports the new VERSION.
    program.write(tlm.LMS_CTRL, LMS_ON)
    program.read(tlm.LMS_CTRL)
    stream(program, model, beats, READER0_SECTORS * tlm.SECTOR_BEATS, (TRAINED_TAG + 1) * tlm.SECTOR_BEATS, packets)
    program.idle(tlm.LMS_ANSWER_CYCLES)
    if model.lms_version != 1:
        raise ValueError(f"stimulus: {model.lms_version} updates landed in the model, expected 1")
    program.read_status(model.lms_version & tlm.LMS_VERSION_MASK)
    program.write(tlm.LMS_CTRL, LMS_OFF)

    set_params(program, joint.params, reader1=True)
    stream(program, model, beats, (TRAINED_TAG + 1) * tlm.SECTOR_BEATS, len(beats), packets)
    if len(packets) != SECTORS:
        raise ValueError(f"stimulus: {len(packets)} sectors bound in the model, expected {SECTORS}")

    # registers once the block is idle
    status_low = len(model.queue) | ((1 << 24) if model.records else 0)
    program.add(OP_STATUS, tlm.STATUS, status_low, STATUS_EXACT_MASK)
    program.reads += 1
    program.add(OP_READ, tlm.IRQ_STATUS, model.irq_status, tlm.MASK32)
    program.reads += 1
    for index, name in enumerate(tlm.COUNTER_NAMES):
        low, high = model.counters[name]
        program.add(OP_RANGE, tlm.COUNTERS + 4 * index, low & tlm.MASK32, high=high & tlm.MASK32)
        program.reads += 1
    program.write(tlm.IRQ_ENABLE, tlm.IRQ_MASK)
    program.idle(4)
    program.add(OP_IRQ, data=int(model.irq_expected()))

    # records in delivery order, which the testbench takes from the packets it saw
    records = {}
    for order, record in enumerate(list(model.records)):
        if record.trained is None or record.version is None:
            raise ValueError(f"stimulus: the model leaves TRAINED or VERSION of tag {record.tag} open")
        rec0 = ((1 << 31) | record.tag | (record.status << 8) | (record.passes << 12)
                | (record.iterations << 16) | (int(record.held) << 24) | (record.code << tlm.REC0_CODE_BIT))
        rec1 = (record.unsat | int(record.trained) << tlm.REC1_TRAINED_BIT
                | record.version << tlm.REC1_VERSION_LSB)
        records[record.tag] = (rec0, rec1)
        program.add(OP_RECORD, tlm.REC0, order)
        program.add(OP_RECORD, tlm.REC1, order)
        program.reads += 2
        program.write(tlm.REC_POP, 0)
    if model.records:
        raise ValueError(f"model keeps {len(model.records)} records after the pops")
    program.add(OP_READ, tlm.REC0, 0, 1 << 31)
    program.reads += 1
    program.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)
    program.add(OP_READ, tlm.IRQ_STATUS, model.irq_status, tlm.MASK32)
    program.reads += 1
    program.idle(4)
    program.add(OP_IRQ, data=0)
    program.write(tlm.IRQ_ENABLE, 0)
    program.add(OP_END)
    return program, beats, packets, records, tags


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the vector files and their include file")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    program, beats, packets, records, tags = build(args.seed)

    (out / "program.hex").write_text("".join(f"{line:032x}\n" for line in program.lines))
    (out / "input.hex").write_text("".join(f"{last:01x}{tid:02x}{user:05x}{data:024x}\n"
                                           for data, user, tid, last in beats))
    # every sector has a block of the longest packet, and a shorter packet leaves the rest unset
    expected = []
    for slot, tag in enumerate(tags):
        packet = packets[tag]
        expected.append(f"@{slot * tlm.OUT_BEATS:x}\n")
        expected += [f"{user:09x}{data:032x}\n" for data, user in zip(packet.data, packet.user)]
    (out / "packets.hex").write_text("".join(expected))
    (out / "tags.hex").write_text("".join(f"{len(packets[tag].data):03x}{tag:02x}{records[tag][0]:08x}"
                                          f"{records[tag][1]:08x}\n" for tag in tags))
    total = sum(len(packets[tag].data) for tag in tags)

    include = [
        f"localparam int VEC_PROGRAM_LINES = {len(program.lines)};",
        f"localparam int VEC_INPUT_BEATS = {len(beats)};",
        f"localparam int VEC_SECTORS = {len(tags)};",
        f"localparam int VEC_PACKET_BEATS = {tlm.OUT_BEATS};",
        f"localparam int VEC_PACKET_TOTAL = {total};",
        f"localparam int VEC_READS = {program.reads};",
        f"localparam int VEC_SEED = {args.seed};",
        f'localparam string VEC_PROGRAM_FILE = "{out / "program.hex"}";',
        f'localparam string VEC_INPUT_FILE = "{out / "input.hex"}";',
        f'localparam string VEC_PACKET_FILE = "{out / "packets.hex"}";',
        f'localparam string VEC_TAG_FILE = "{out / "tags.hex"}";',
    ]
    (out / "gls_vectors.svh").write_text("\n".join(include) + "\n")
    codes = "".join(tlm.CODE_NAMES[code] for code in CODES)
    print(f"gls-vectors: seed {args.seed}, {len(tags)} sectors of {len(beats) // len(tags)} beats in codes {codes}, "
          f"{total} packet beats, {len(program.lines)} bus operations with {program.reads} reads")
    return 0


if __name__ == "__main__":
    sys.exit(main())
