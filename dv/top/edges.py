# Edges sampling rst_n high before the block accepts anything: two in the reset
# synchronizer and one more for the ready registers.
RESET_SYNC_EDGES = 3


class ResetEdges:
    """Edges since rst_n last changed, as one monitor samples them."""

    def __init__(self):
        self.low = 0
        self.high = 0

    def sample(self, rst_n):
        if rst_n:
            self.low = 0
            self.high += 1
        else:
            self.high = 0
            self.low += 1
        return bool(rst_n)

    @property
    def early(self):
        """Whether no port may accept anything yet at this edge."""
        return 0 < self.high <= RESET_SYNC_EDGES
