from apb_agent import RegisterSequence

# REGISTER MAP
ID = 0x000
VERSION = 0x004
BUILD = 0x008
QSTATUS = 0x010
FREE = 0x014
RETIRED0 = 0x020
POINTERS0 = 0x030
WDOG_LIMIT0 = 0x040
HALT_CLEAR = 0x050
IRQ_ENABLE = 0x054
IRQ_STATUS = 0x058
ERR_STATUS = 0x060
ERR_DATA0 = 0x064
ERR_DATA1 = 0x068
ERR_DATA2 = 0x06C
ERR_DATA3 = 0x070
ERR_POP = 0x074
BAR_SELECT = 0x080
BAR_STATUS = 0x084
BAR_BYTES = 0x088
BAR_PHASES = 0x08C
BAR_RELOAD = 0x090
BAR_RELOAD_BYTES = 0x094
ID_VALUE = 0x5957_4D41


class Registers:
    """Register reads and writes as sequences on the APB agent."""

    def __init__(self, agent):
        self.sequencer = agent.sequencer
        self.host = agent.driver.host

    async def read(self, address, error_expected=False):
        sequence = RegisterSequence("read", address, error_expected=error_expected)
        await sequence.start(self.sequencer)
        return sequence.result

    async def write(self, address, value, error_expected=False):
        sequence = RegisterSequence("write", address, True, value, error_expected)
        await sequence.start(self.sequencer)
