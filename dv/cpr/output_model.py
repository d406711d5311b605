"""Clock-level model of the soft demapper and the LLR packer, written from their unit page."""

GRID_LOG2 = {0: 9, 1: 8, 2: 7}
BITS = {0: 1, 1: 2, 2: 3}
FIFO_DEPTH = 4
DEMAP_LATENCY = 5


def round_sat(value, shift, width):
    value = (value + (1 << (shift - 1))) >> shift
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, value))


def metrics(x, fmt):
    g = 1 << GRID_LOG2[fmt]
    t = abs(x)
    sign = 1 if x >= 0 else -1
    if fmt == 0:
        return [x]
    if fmt == 1:
        bit0 = t if t <= 2 * g else 2 * t - 2 * g
        return [sign * bit0, t - 2 * g]
    if t <= 2 * g:
        bit0 = t
    elif t <= 4 * g:
        bit0 = 2 * t - 2 * g
    elif t <= 6 * g:
        bit0 = 3 * t - 6 * g
    else:
        bit0 = 4 * t - 12 * g
    if t <= 2 * g:
        bit1 = 2 * t - 6 * g
    elif t <= 6 * g:
        bit1 = t - 4 * g
    else:
        bit1 = 2 * t - 10 * g
    bit2 = 2 * g - t if t <= 4 * g else t - 6 * g
    return [sign * bit0, bit1, bit2]


def llrs(symbols, fmt, scale):
    """Dense LLRs of one word; symbols is the list of (I, Q), X symbols then Y symbols."""
    shift = 6 + GRID_LOG2[fmt]
    out = []
    for i, q in symbols:
        for value in (i, q):
            out += [round_sat(m * scale, shift, 5) for m in metrics(value, fmt)]
    return out


def pack_llrs(values):
    word = 0
    for index, value in enumerate(values):
        word |= (value & 31) << (5 * index)
    return word


class Output:
    def __init__(self, lanes):
        self.lanes = lanes
        self.chunk = 2 * lanes
        self.reset()

    def reset(self):
        self.format_active = 0
        self.scale_active = 256
        self.port = None
        self.pipe = [None] * (DEMAP_LATENCY - 1)
        self.enable_q = False
        self.pack_port = (None, False)
        self.fill = 0
        self.held = []
        self.first = False
        self.beat = None
        self.fifo = []
        self.token_out = False
        self.partial = False
        self.overflow = False

    def outputs(self):
        """What the ports show in this clock."""
        head = self.fifo[0] if self.fifo else None
        return {"tvalid": head is not None, "head": head, "token_out": self.token_out,
                "partial": self.partial, "overflow": self.overflow, "demap": self.pipe[-1]}

    def clock(self, valid, token, symbols, sh_format, sh_scale, enable, tready):
        token_in, symbols_in, enable_in = token, symbols, enable
        # fifo
        pop = bool(self.fifo) and tready
        fifo = self.fifo[1:] if pop else list(self.fifo)
        overflow = False
        if self.beat is not None:
            if len(self.fifo) < FIFO_DEPTH or pop:
                fifo.append(self.beat)
            else:
                overflow = True

        # packer, one clock behind its port stage
        word, enable = self.pack_port
        self.pack_port = (self.pipe[-1], enable_in)
        rise = enable and not self.enable_q
        fall = (not enable) and self.enable_q
        start = 0 if rise else self.fill
        partial = fall and self.fill != 0
        token_out = self.pack_port[0] is not None and self.pack_port[0]["token"]
        beat = None
        complete = False
        if word is not None and enable:
            chunks = word["format"] + 1
            values = word["llrs"]
            pieces = self.held[:start] + [values[c * self.chunk:(c + 1) * self.chunk] for c in range(chunks)]
            if len(pieces) >= 3:
                complete = True
                beat = (pieces[0] + pieces[1] + pieces[2], word["format"] | (4 if (self.first or rise) else 0))
                self.held = pieces[3:]
            else:
                self.held = pieces
            self.fill = len(self.held)
        elif fall or rise:
            self.fill = 0
            self.held = []
        if complete:
            self.first = False
        elif rise:
            self.first = True
        self.enable_q = enable

        # demapper, one clock behind its port stage
        new = None
        if self.port is not None:
            token, symbols = self.port
            fmt = sh_format if token else self.format_active
            scale = sh_scale if token else self.scale_active
            if token:
                self.format_active, self.scale_active = sh_format, sh_scale
            values = llrs(symbols, fmt, scale)
            values += [0] * (6 * self.lanes - len(values))
            new = {"token": bool(token), "format": fmt, "llrs": values}
        self.pipe = [new] + self.pipe[:-1]
        self.port = (token_in, symbols_in) if valid else None

        self.fifo = fifo
        self.beat = beat
        self.token_out = token_out
        self.partial = partial
        self.overflow = overflow
