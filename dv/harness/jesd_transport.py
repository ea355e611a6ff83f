"""JESD204 transport layer of one chain's DAC link, as a testbench model."""

from dataclasses import dataclass

import numpy as np

OCTET_BITS = 8


@dataclass(frozen=True)
class LinkParameters:
    """L, M, S and N' of one link. N equals N', so there are no control or tail bits.

    Converter 0 carries I and converter 1 carries Q.
    """

    lanes: int = 1
    converters: int = 2
    samples_per_frame: int = 2
    sample_bits: int = 16

    def __post_init__(self):
        if self.lanes < 1 or self.frame_bits % (OCTET_BITS * self.lanes):
            raise ValueError(f"{self.frame_bits} bits per frame do not fill whole octets on {self.lanes} lanes")

    @property
    def frame_bits(self):
        return self.converters * self.samples_per_frame * self.sample_bits

    @property
    def octets_per_frame(self):
        """F, the octets that one frame places on each lane."""
        return self.frame_bits // (OCTET_BITS * self.lanes)


@dataclass
class Frame:
    cycle: int
    lanes: tuple


class TransportFramer:
    """Collects samples per converter and turns every S of each into one frame."""

    def __init__(self, parameters):
        self.parameters = parameters
        self.waiting = [[] for _ in range(parameters.converters)]
        self.frames = []

    def push(self, cycle, samples):
        """Add the samples of one DAC clock, a time-ordered sequence per converter.

        Returns the number of frames completed in this clock.
        """
        link = self.parameters
        if len(samples) != link.converters:
            raise ValueError(f"{len(samples)} sample groups for {link.converters} converters")
        for queue, values in zip(self.waiting, samples):
            queue.extend(int(value) for value in values)

        completed = 0
        while all(len(queue) >= link.samples_per_frame for queue in self.waiting):
            self.frames.append(Frame(cycle, self.split(self.assemble())))
            completed += 1
        return completed

    def push_pair(self, cycle, i0, q0, i1, q1):
        return self.push(cycle, [(i0, i1), (q0, q1)])

    def assemble(self):
        # Converter by converter, each converter's samples oldest first, every sample MSB first
        link = self.parameters
        mask = (1 << link.sample_bits) - 1
        word = 0
        for queue in self.waiting:
            for value in queue[: link.samples_per_frame]:
                word = (word << link.sample_bits) | (value & mask)
            del queue[: link.samples_per_frame]
        return word.to_bytes(link.frame_bits // OCTET_BITS, "big")

    def split(self, octets):
        # Lane 0 takes the first F octets of the frame, lane 1 the next F, and so on
        count = self.parameters.octets_per_frame
        return tuple(octets[lane * count : (lane + 1) * count] for lane in range(self.parameters.lanes))

    def lane_octets(self):
        """Octet stream of each lane, shape (L, frames * F), in the order the lane sends it."""
        link = self.parameters
        streams = np.zeros((link.lanes, len(self.frames) * link.octets_per_frame), dtype=np.uint8)
        for lane in range(link.lanes):
            data = b"".join(frame.lanes[lane] for frame in self.frames)
            streams[lane] = np.frombuffer(data, dtype=np.uint8)
        return streams

    def frame_cycles(self):
        return np.array([frame.cycle for frame in self.frames], dtype=np.int64)


@dataclass
class LinkCapture:
    parameters: LinkParameters
    lanes: np.ndarray
    frame_cycles: np.ndarray
    frames_per_clock: np.ndarray


def frame_recording(recording, parameters):
    """Pass every valid, out-of-reset clock of a DAC recording through the framer.

    frames_per_clock has one entry per recorded clock, zero where the pair was not valid.
    """
    framer = TransportFramer(parameters)
    count = len(recording.valid)
    frames_per_clock = np.zeros(count, dtype=np.int64)
    for k in range(count):
        if recording.valid[k] and recording.rst_n[k]:
            frames_per_clock[k] = framer.push_pair(
                recording.first_cycle + k, recording.i0[k], recording.q0[k], recording.i1[k], recording.q1[k]
            )
    leftover = [len(queue) for queue in framer.waiting]
    if any(leftover):
        raise ValueError(f"samples left over that fill no frame: {leftover} per converter")
    return LinkCapture(parameters, framer.lane_octets(), framer.frame_cycles(), frames_per_clock)


# Wide pairs

@dataclass
class WideRecording:
    """DAC clocks of a wide pair, samples 0 to 3 of each clock as (clocks, 4) arrays.

    The lead's port gives samples 0 and 1, the partner's samples 2 and 3.
    """

    first_cycle: int
    rst_n: np.ndarray
    valid: np.ndarray
    i: np.ndarray
    q: np.ndarray

    def samples(self, valid_only=True):
        """Complex wide samples in the order of v, four per clock."""
        values = self.i + 1j * self.q
        if valid_only:
            values = values[self.valid.astype(bool)]
        return values.reshape(-1)


def join_wide(lead, partner):
    """One WideRecording from the lead's and the partner's recordings of the same clocks."""
    if lead.first_cycle != partner.first_cycle or len(lead.valid) != len(partner.valid):
        raise ValueError(
            f"lead recording starts at cycle {lead.first_cycle} with {len(lead.valid)} clocks, "
            f"partner at {partner.first_cycle} with {len(partner.valid)}"
        )
    differ = np.flatnonzero(lead.valid != partner.valid)
    if len(differ):
        raise ValueError(f"dac_valid of the lead and the partner differ in {len(differ)} clocks, "
                         f"first at cycle {lead.first_cycle + differ[0]}")
    i = np.stack([lead.i0, lead.i1, partner.i0, partner.i1], axis=1)
    q = np.stack([lead.q0, lead.q1, partner.q0, partner.q1], axis=1)
    return WideRecording(lead.first_cycle, lead.rst_n & partner.rst_n, lead.valid, i, q)


def wide_link(lanes):
    """Link parameters of a wide pair: four samples per converter and frame, one frame per clock."""
    return LinkParameters(lanes=lanes, samples_per_frame=4)


def frame_wide_recording(wide, parameters):
    """As frame_recording, for the four samples of each valid clock of a wide pair."""
    framer = TransportFramer(parameters)
    count = len(wide.valid)
    frames_per_clock = np.zeros(count, dtype=np.int64)
    for k in range(count):
        if wide.valid[k] and wide.rst_n[k]:
            frames_per_clock[k] = framer.push(wide.first_cycle + k, [wide.i[k], wide.q[k]])
    leftover = [len(queue) for queue in framer.waiting]
    if any(leftover):
        raise ValueError(f"samples left over that fill no frame: {leftover} per converter")
    return LinkCapture(parameters, framer.lane_octets(), framer.frame_cycles(), frames_per_clock)
