"""AXI4 subordinate memory and the LUT and pulse sinks for the AXI manager unit test."""

from collections import deque

BEAT_BYTES = 16
SIZE_16 = 4
INCR = 1
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
EXPORT_ID = 0
IMPORT_ID = 1
CACHE = 0b0011
BOUNDARY = 4096


def value(handle):
    v = handle.value
    assert v.is_resolvable, f"{handle._name} is not resolvable"
    return int(v)


class AxiSubordinate:
    """Byte memory behind all five AXI4 channels, with latency, random backpressure and
    injected error responses. It checks the channel rules as it goes."""

    def __init__(self, rng, aw_ready=1.0, w_ready=1.0, ar_ready=1.0, r_rate=1.0,
                 b_latency=(1, 4), r_latency=(2, 6), aw_with_b=False):
        self.rng = rng
        self.aw_ready_p = aw_ready
        self.aw_with_b = aw_with_b
        self.w_ready_p = w_ready
        self.ar_ready_p = ar_ready
        self.r_rate = r_rate
        self.b_latency = b_latency
        self.r_latency = r_latency
        self.mem = {}
        self.b_errors = {}
        self.r_errors = {}
        self.reset()

    def reset(self):
        """Drop every transaction in flight, as a subordinate reset with the block."""
        self.aw_queue = deque()
        self.w_beat = 0
        self.b_queue = deque()
        self.b_current = None
        self.ar_queue = deque()
        self.r_current = None
        self.r_beat = 0
        self.held = {}
        self.since = {}
        self.drive_state = {}
        self.aw_count = 0
        self.ar_count = 0
        self.outstanding = 0
        self.max_outstanding = 0
        self.ar_outstanding = 0
        self.max_ar_outstanding = 0
        self.aw_log = []
        self.w_log = []
        self.b_log = []
        self.ar_log = []
        self.r_log = []

    # Inputs of this cycle
    def drive(self, dut, cycle):
        rng = self.rng
        aw_ready = rng.random() < self.aw_ready_p
        w_ready = rng.random() < self.w_ready_p
        ar_ready = rng.random() < self.ar_ready_p
        if self.b_current is None and self.b_queue and self.b_queue[0][0] <= cycle:
            self.b_current = self.b_queue.popleft()[1]
        # Optionally take an address only with a write response, or when no write is open.
        if self.aw_with_b:
            aw_ready = self.b_current is not None or not (self.aw_queue or self.b_queue)
        if self.r_current is None and self.ar_queue and self.ar_queue[0]["due"] <= cycle \
                and rng.random() < self.r_rate:
            burst = self.ar_queue[0]
            addr = burst["addr"] + BEAT_BYTES * self.r_beat
            data = int.from_bytes(bytes(self.mem.get(addr + k, 0) for k in range(BEAT_BYTES)),
                                  "little")
            resp = self.r_errors.get((burst["index"], self.r_beat), OKAY)
            self.r_current = {"data": data, "resp": resp, "last": self.r_beat == burst["len"]}
        dut.m_axi_awready.value = int(aw_ready)
        dut.m_axi_wready.value = int(w_ready)
        dut.m_axi_arready.value = int(ar_ready)
        dut.m_axi_bvalid.value = int(self.b_current is not None)
        dut.m_axi_bresp.value = self.b_current if self.b_current is not None else 0
        dut.m_axi_bid.value = EXPORT_ID
        r = self.r_current
        dut.m_axi_rvalid.value = int(r is not None)
        dut.m_axi_rdata.value = r["data"] if r else 0
        dut.m_axi_rresp.value = r["resp"] if r else 0
        dut.m_axi_rlast.value = int(r["last"]) if r else 0
        dut.m_axi_rid.value = IMPORT_ID
        self.drive_state = {"aw": aw_ready, "w": w_ready, "ar": ar_ready}

    def _stable(self, name, valid, ready, payload, cycle):
        """A valid that was not taken must stay, with the same payload. Returns the cycle in
        which the payload first appeared."""
        if name in self.held:
            assert valid, f"cycle {cycle}: {name} valid dropped before ready"
            assert payload == self.held[name], f"cycle {cycle}: {name} payload changed before ready"
        else:
            self.since[name] = cycle
        if valid and not ready:
            self.held[name] = payload
        else:
            self.held.pop(name, None)
        return self.since[name]

    # Outputs of this cycle and the handshakes at the next edge
    def sample(self, dut, cycle):
        aw_valid = value(dut.m_axi_awvalid)
        aw = None
        if aw_valid:
            aw = (value(dut.m_axi_awid), value(dut.m_axi_awaddr), value(dut.m_axi_awlen),
                  value(dut.m_axi_awsize), value(dut.m_axi_awburst), value(dut.m_axi_awcache),
                  value(dut.m_axi_awprot))
            self._check_request("AW", aw, EXPORT_ID, cycle)
        aw_since = self._stable("AW", aw_valid, self.drive_state["aw"], aw, cycle)

        w_valid = value(dut.m_axi_wvalid)
        w = None
        if w_valid:
            w = (value(dut.m_axi_wdata), value(dut.m_axi_wstrb), value(dut.m_axi_wlast))
        w_since = self._stable("W", w_valid, self.drive_state["w"], w, cycle)

        ar_valid = value(dut.m_axi_arvalid)
        ar = None
        if ar_valid:
            ar = (value(dut.m_axi_arid), value(dut.m_axi_araddr), value(dut.m_axi_arlen),
                  value(dut.m_axi_arsize), value(dut.m_axi_arburst), value(dut.m_axi_arcache),
                  value(dut.m_axi_arprot))
            self._check_request("AR", ar, IMPORT_ID, cycle)
        ar_since = self._stable("AR", ar_valid, self.drive_state["ar"], ar, cycle)

        b_ready = value(dut.m_axi_bready)
        r_ready = value(dut.m_axi_rready)

        if aw_valid and self.drive_state["aw"]:
            self.aw_queue.append({"addr": aw[1], "len": aw[2], "index": self.aw_count})
            self.aw_log.append((cycle, aw[1], aw[2], aw_since))
            self.aw_count += 1
            self.outstanding += 1
            self.max_outstanding = max(self.max_outstanding, self.outstanding)

        if w_valid and self.drive_state["w"]:
            assert self.aw_queue, f"cycle {cycle}: W beat with no accepted AW"
            burst = self.aw_queue[0]
            data, strb, last = w
            addr = burst["addr"] + BEAT_BYTES * self.w_beat
            for k in range(BEAT_BYTES):
                if (strb >> k) & 1:
                    self.mem[addr + k] = (data >> (8 * k)) & 0xFF
            self.w_log.append((cycle, addr, strb, data, last, w_since))
            is_last = self.w_beat == burst["len"]
            assert last == int(is_last), f"cycle {cycle}: wlast {last} on beat {self.w_beat} of len {burst['len']}"
            if is_last:
                self.aw_queue.popleft()
                self.w_beat = 0
                resp = self.b_errors.get(burst["index"], OKAY)
                self.b_queue.append((cycle + self.rng.randint(*self.b_latency), resp))
            else:
                self.w_beat += 1

        if self.b_current is not None and b_ready:
            self.b_log.append((cycle, self.b_current))
            self.b_current = None
            self.outstanding -= 1

        if ar_valid and self.drive_state["ar"]:
            self.ar_queue.append({"addr": ar[1], "len": ar[2], "index": self.ar_count,
                                  "due": cycle + self.rng.randint(*self.r_latency)})
            self.ar_log.append((cycle, ar[1], ar[2], ar_since))
            self.ar_count += 1
            self.ar_outstanding += 1
            self.max_ar_outstanding = max(self.max_ar_outstanding, self.ar_outstanding)

        if self.r_current is not None and r_ready:
            self.r_log.append((cycle, self.r_current["resp"], self.r_current["last"]))
            if self.r_current["last"]:
                self.ar_queue.popleft()
                self.r_beat = 0
                self.ar_outstanding -= 1
            else:
                self.r_beat += 1
            self.r_current = None

    def _check_request(self, name, req, want_id, cycle):
        ident, addr, length, size, burst, cache, prot = req
        assert ident == want_id, f"cycle {cycle}: {name} id {ident}"
        assert length <= 15, f"cycle {cycle}: {name} len {length}"
        assert size == SIZE_16 and burst == INCR, f"cycle {cycle}: {name} size {size} burst {burst}"
        assert cache == CACHE and prot == 0, f"cycle {cycle}: {name} cache {cache} prot {prot}"
        assert addr % BEAT_BYTES == 0, f"cycle {cycle}: {name} address {addr:#x} not aligned"
        end = addr + BEAT_BYTES * (length + 1) - 1
        assert addr // BOUNDARY == end // BOUNDARY, f"cycle {cycle}: {name} {addr:#x} len {length} crosses 4 KB"

    def idle(self):
        return not (self.aw_queue or self.b_queue or self.b_current is not None or self.ar_queue
                    or self.r_current is not None)


class LutSink:
    """LUT write ports of all chains, with random ready, recording accepted writes."""

    def __init__(self, rng, chains, ready=1.0):
        self.rng = rng
        self.chains = chains
        self.ready_p = ready
        self.reset()

    def reset(self):
        self.ready = 0
        self.held = None
        self.since = 0
        self.writes = []

    def drive(self, dut):
        self.ready = sum(int(self.rng.random() < self.ready_p) << c for c in range(self.chains))
        dut.lut_wr_ready.value = self.ready

    def sample(self, dut, cycle):
        valid = value(dut.lut_wr_valid)
        assert valid & (valid - 1) == 0, f"cycle {cycle}: lut_wr_valid {valid:#b} not one-hot"
        payload = None
        if valid:
            payload = (value(dut.lut_wr_chain), value(dut.lut_wr_bank), value(dut.lut_wr_branch),
                       value(dut.lut_wr_entry), value(dut.lut_wr_gain))
            assert valid == 1 << payload[0], f"cycle {cycle}: valid {valid:#b} for chain {payload[0]}"
        if self.held is not None:
            assert payload == self.held, f"cycle {cycle}: LUT write dropped or changed before ready"
        else:
            self.since = cycle
        taken = bool(valid & self.ready)
        self.held = payload if (valid and not taken) else None
        if taken:
            self.writes.append((cycle, payload, self.since))


class PulseSink(LutSink):
    """Pulse write ports of all chains, with random ready, recording accepted rows."""

    def drive(self, dut):
        self.ready = sum(int(self.rng.random() < self.ready_p) << c for c in range(self.chains))
        dut.pulse_wr_ready.value = self.ready

    def sample(self, dut, cycle):
        valid = value(dut.pulse_wr_valid)
        assert valid & (valid - 1) == 0, f"cycle {cycle}: pulse_wr_valid {valid:#b} not one-hot"
        payload = None
        if valid:
            payload = (value(dut.pulse_wr_chain), value(dut.pulse_wr_bank),
                       value(dut.pulse_wr_row), value(dut.pulse_wr_data))
            assert valid == 1 << payload[0], f"cycle {cycle}: valid {valid:#b} for chain {payload[0]}"
        if self.held is not None:
            assert payload == self.held, f"cycle {cycle}: pulse row dropped or changed before ready"
        else:
            self.since = cycle
        taken = bool(valid & self.ready)
        self.held = payload if (valid and not taken) else None
        if taken:
            self.writes.append((cycle, payload, self.since))


class CoefSink(LutSink):
    """Coefficient write port, one for all chains, with random ready, recording accepted writes."""

    def drive(self, dut):
        self.ready = int(self.rng.random() < self.ready_p)
        dut.coef_wr_ready.value = self.ready

    def sample(self, dut, cycle):
        valid = value(dut.coef_wr_valid)
        payload = None
        if valid:
            payload = (value(dut.coef_wr_chain), value(dut.coef_wr_index), value(dut.coef_wr_re),
                       value(dut.coef_wr_im))
        if self.held is not None:
            assert payload == self.held, f"cycle {cycle}: coefficient write dropped or changed before ready"
        else:
            self.since = cycle
        taken = bool(valid and self.ready)
        self.held = payload if (valid and not taken) else None
        if taken:
            self.writes.append((cycle, payload, self.since))
