from cocotb.utils import get_sim_time

CLOCK_PS = 2000


def cycle_now():
    return int(get_sim_time("ps")) // CLOCK_PS
