import numpy as np
from pa_loop import BLOCK, FEEDBACK_BITS, PaLoop

from mtp_model import pa


class PlainLoop(PaLoop):
    """The block service with the rails unpacked field by field, to hold the fast form to."""

    def process(self, words, valid, chain, first_cycle=0):
        rails = [((words >> (16 * k)) & 0xFFFF) for k in range(4)]
        rails = [np.where(r >= 1 << 15, r - (1 << 16), r) for r in rails]
        dac = np.stack([rails[0] + 1j * rails[1], rails[2] + 1j * rails[3]], axis=1).reshape(-1)
        clean = self.models[min(chain, len(self.models) - 1)].run(dac)
        first = self.clock
        clocks = first + np.arange(BLOCK)
        self.clock += BLOCK
        self.blocks += 1
        for entry in self.logs:
            if entry["first"] <= clocks[-1] and not self.complete(entry, first):
                take = (clocks >= entry["first"]) & (clocks < entry["first"] + entry["clocks"])
                if not entry["dac"]:
                    entry["first_cycle"] = first_cycle + int(np.flatnonzero(take)[0])
                entry["dac"].append(dac.reshape(BLOCK, 2)[take].reshape(-1))
                entry["clean"].append(clean.reshape(BLOCK, 2)[take].reshape(-1))
                entry["valid"].append(valid[take])

        # Impairments on the feedback only
        output = clean * self.drive_gain
        delay = np.zeros(2 * BLOCK, dtype=np.int64) + self.delay_samples
        drop = np.zeros(BLOCK, dtype=bool)
        flat = np.zeros(BLOCK, dtype=bool)
        scale = np.ones(2 * BLOCK)
        for episode in self.episodes:
            inside = (clocks >= episode.first) & (clocks <= episode.last)
            if episode.period:
                inside &= (clocks - episode.first) % episode.period < episode.width
            if not inside.any():
                continue
            samples = np.repeat(inside, 2)
            if episode.kind == "drop":
                drop |= inside
            elif episode.kind == "flat":
                flat |= inside
            elif episode.kind == "gain":
                scale[samples] = episode.value
            elif episode.kind == "delay":
                delay[samples] += int(episode.value)
        self.history = np.concatenate([self.history[2 * BLOCK :], output * scale])
        index = len(self.history) - 2 * BLOCK + np.arange(2 * BLOCK) - delay
        delayed = self.history[index]
        noise = None
        if self.noise_power > 0:
            noise = np.sqrt(self.noise_power / 2) * (
                self.rng.standard_normal(2 * BLOCK) + 1j * self.rng.standard_normal(2 * BLOCK))
        code_i, code_q = pa.to_feedback(delayed, noise)
        code_i = code_i.reshape(BLOCK, 2)
        code_q = code_q.reshape(BLOCK, 2)
        if flat.any():
            code_i[flat] = 1234
            code_q[flat] = -321
        mask = (1 << FEEDBACK_BITS) - 1
        fields = [code_i[:, 0], code_q[:, 0], code_i[:, 1], code_q[:, 1]]
        answer = np.zeros(BLOCK, dtype=np.int64)
        for k, field in enumerate(fields):
            answer |= (field & mask) << (FEEDBACK_BITS * k)
        answer |= (~drop).astype(np.int64) << (4 * FEEDBACK_BITS)
        return answer



def run_blocks(loop, blocks, valid):
    loop.set_noise(30.0, 4.0e6)
    loop.add_episode("gain", 20, 300, value=0.7)
    loop.add_episode("delay", 400, 500, value=3)
    loop.add_episode("drop", 1000, 800, period=16, width=3)
    loop.add_episode("flat", 2100, 90)
    entries = [loop.log(700), None]
    answers = []
    for number, words in enumerate(blocks):
        if number == 10:
            entries[1] = loop.log(1500)
        answers.append(loop.process(words, valid[number], number % 2, first_cycle=7 + 200 * number))
    return answers, entries


def test_block_service_matches_plain_unpacking():
    rng = np.random.default_rng(9)
    count = 24
    extremes = np.array([0, -1, np.iinfo(np.int64).min, np.iinfo(np.int64).max], dtype=np.int64)
    blocks = [rng.integers(np.iinfo(np.int64).min, np.iinfo(np.int64).max, BLOCK, dtype=np.int64, endpoint=True)
              for _ in range(count)]
    blocks[0][:4] = extremes
    valid = rng.random((count, BLOCK)) < 0.9
    fast, fast_logs = run_blocks(PaLoop(None, seed=5, chains=2), blocks, valid)
    plain, plain_logs = run_blocks(PlainLoop(None, seed=5, chains=2), blocks, valid)
    for ours, theirs in zip(fast, plain):
        assert np.array_equal(ours, theirs)
    for ours, theirs in zip(fast_logs, plain_logs):
        assert ours["first_cycle"] == theirs["first_cycle"]
        for key in ("dac", "clean", "valid"):
            assert len(ours[key]) == len(theirs[key])
            for a, b in zip(ours[key], theirs[key]):
                # Bit patterns, so that a zero of the other sign would show as well
                assert np.array_equal(np.asarray(a).view(np.uint8), np.asarray(b).view(np.uint8)), key
