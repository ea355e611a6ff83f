"""Top-level cases of a wide pair on the two-chain build."""

import cocotb
import numpy as np

from dfe_env import Dfe, Stream, expect
from mtp_model import CarrierConfig, ChainConfig, stimulus

FS_WIDE = 737.28e6
FS_DAC = 2 * FS_WIDE
BACKOFF_DB = 15.0
OFFSETS_HZ = (-150e6, 150e6)
OCCUPIED_HZ = 49.14e6
# Between the carriers nothing but filter stopband and NCO spurs can land
QUIET_HZ = 60e6
QUIET_LIMIT_DB = -50.0


def wide_fcw(offset_hz):
    return int(round(offset_hz / FS_WIDE * 2**32)) & 0xFFFFFFFF


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def wide_pair_bypass_smoke(dut):
    """Pair 0 wide with CFR off and the predistorter bypassed: both DAC ports carry the wide stream."""
    dfe = Dfe(dut)
    await dfe.start()
    await dfe.write("PAIR_CTRL", dfe.regs["PAIR_CTRL"].encode(wide=1))
    await dfe.commit()
    expect(await dfe.read("PAIR_CTRL") == 1, "PAIR_CTRL.WIDE of pair 0 did not stick")

    carriers = tuple(CarrierConfig(True, 3, wide_fcw(offset), 12000) for offset in OFFSETS_HZ)
    await dfe.write_chain(0, ChainConfig(enable=True, carriers=carriers))
    streams = []
    for port in range(2):
        samples = stimulus.nr_carrier(40 + port, symbols=1, bw_class=3, backoff_db=BACKOFF_DB)
        streams.append(Stream(port, samples, np.zeros(len(samples), dtype=np.int64)))
    await dfe.load_streams(streams)
    length = min(s.strobes for s in streams)
    clocks = 3 * length - 3
    await dfe.start_streams(streams)
    await dfe.record([0, 1], clocks, on_valid=True)
    await dfe.commit()
    recordings = await dfe.collect([0, 1])

    for port in range(2):
        dfe.first_accept(port)
    lead, partner = recordings[0], recordings[1]
    expect(lead.first_cycle == partner.first_cycle, f"DAC valid rises in clock {lead.first_cycle} on the lead "
           f"and {partner.first_cycle} on the partner")
    lanes = [lead.samples().reshape(-1, 2), partner.samples().reshape(-1, 2)]
    expect(len(lanes[0]) == len(lanes[1]) > 1000, f"{len(lanes[0])} and {len(lanes[1])} clocks on the two ports")
    count = min(len(lanes[0]), len(lanes[1]))
    for index, lane in enumerate(lanes):
        expect(np.max(np.abs(lane)) > 1000, f"port {index} carries no signal")

    # The four samples of a clock in the order lead s0, s1, partner s0, s1 make the wide stream
    stream = np.concatenate([lanes[0][:count], lanes[1][:count]], axis=1).reshape(-1)
    body = stream[len(stream) // 8 : len(stream) - len(stream) // 8]
    window = np.hanning(len(body))
    spectrum = np.abs(np.fft.fftshift(np.fft.fft(body * window))) ** 2
    freq = np.fft.fftshift(np.fft.fftfreq(len(body), 1 / FS_DAC))
    figures = {}
    for offset in OFFSETS_HZ:
        band = np.abs(freq - offset) <= OCCUPIED_HZ
        figures[offset] = float(np.mean(spectrum[band]))
    quiet = np.abs(freq) <= QUIET_HZ
    gap_db = float(10 * np.log10(np.mean(spectrum[quiet]) / min(figures.values())))
    dut._log.info(f"wide pair: {count} clocks on both ports, carrier power densities {figures}, "
                  f"gap between carriers {gap_db:.1f} dB")
    expect(gap_db <= QUIET_LIMIT_DB, f"gap between the carriers at {gap_db:.1f} dB, limit {QUIET_LIMIT_DB} dB")
    ratio = max(figures.values()) / min(figures.values())
    expect(ratio < 4, f"carriers differ by {10 * np.log10(ratio):.1f} dB")
