import os
import random
import time

import pyuvm

from env import TopTest, save_metrics
from mtmodel import tlm
from mtmodel.sector import GOOD
from stimulus import Stimulus
from stream import FULL
from timing import cycle_now

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SECTORS = 2

# cycles between the last push and the first start beat, past the 16 of the push setup
PUSH_LEAD = 24


@pyuvm.test()
class GateLevelSectors(TopTest):
    """Good sectors through the synthesized netlist, with their packets and the registers checked by the model."""

    def start_of_simulation_phase(self):
        random.seed(SEED)
        self.stim = Stimulus(SEED, snr_db=12.0)
        self.started = time.time()

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.source.pacing = FULL

        await self.read(tlm.ID)
        await self.set_params(self.stim.params)
        for tag in range(SECTORS):
            await self.push(tag, expect=True)
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(tag) for tag in range(SECTORS)])
        await self.quiesce()

        packets = self.env.scoreboard.packets
        self.expect(len(packets) == SECTORS, f"{len(packets)} packets delivered, expected {SECTORS}")
        statuses = [self.model.result(sector).status_name for sector in self.model.sectors]
        self.expect(len(statuses) == SECTORS and all(self.model.result(sector).status == GOOD
                                                     for sector in self.model.sectors),
                    f"model statuses {statuses}, expected {SECTORS} GOOD sectors")
        elapsed = time.time() - self.started
        cycles = cycle_now()
        save_metrics(type(self).__name__, {"sectors": SECTORS, "packets": len(packets), "cycles": cycles,
                                           "seconds": round(elapsed, 1),
                                           "cycles_per_second": round(cycles / elapsed, 2) if elapsed else None})
        self.logger.info(f"{len(packets)} packets in {cycles} cycles, {elapsed:.0f} s")

    def record_decoder_figures(self):
        # the netlist is flat, so the decoder's layer counters have no name to read
        return None
