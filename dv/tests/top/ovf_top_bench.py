# ----------------------------------------------------------------------------
# ovf_top_bench.py: top-level bench, stimulus and scoreboards
# ----------------------------------------------------------------------------
import sys
from collections import Counter
from dataclasses import replace
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

REPO = Path(__file__).resolve().parents[3]
for path in (REPO / "dv" / "bfm", REPO / "dv" / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from ovf_apb_master import ApbMaster                                  # noqa: E402
from ovf_axi_slave import AxiWriteSlave                               # noqa: E402
from ovf_axis_source import AxisSource                                # noqa: E402
from ovf_bfm_util import CLOCK_PS, cycle, value, wait_cycles          # noqa: E402
from ovf_monitors import (CrossingMonitor, HandshakeMonitor, TriggerMonitor,  # noqa: E402
                          WriteMonitor)
from ovfmodel.consts import N_RES, P, R, TEST_SIZE                    # noqa: E402
from ovfmodel.detect import Record                                    # noqa: E402
from ovfmodel.dma import DmaModel                                     # noqa: E402
from ovfmodel.frontend import (IDLE_FILL_MAX, IDLE_ROUNDS, SEQ_MOD,  # noqa: E402
                               SHADOWED, Config)
from ovfmodel.plan import ZERO_DM_STEPS, compile_plan, mf_tables     # noqa: E402
from ovfmodel.stimulus import Pulse, make_spectra                     # noqa: E402
from ovfmodel.top import TopModel, spectrum_beats                     # noqa: E402

# ============================================================================
# Rates and addresses
# ============================================================================
ROUND_CYCLES = 2289
LIGHT_ROUND_CYCLES = 1200
TRIGGER_BOUND_ROUNDS = 64
RING_BASE = 0x8000_0000
RING_LOG2 = 10
N_BEAM = TEST_SIZE.n_beam
N_DM = TEST_SIZE.n_dm
SNR_ONE = 256
SNR_W = P["SN_W"]
LINK_DELAY = 8

# Idle input. A stretch that ends within IDLE_MARGIN cycles of an idle close's due time
# is refused, because the port timing of the count is not the bench's to know. A drain
# sends a late packet every KEEPALIVE_CYCLES of idle input, so that it closes no round.
# SETTLE_CYCLES is the least time from the last idle close to a comparison with the model.
assert TEST_SIZE.round_cycles == ROUND_CYCLES
IDLE_MARGIN = 400
KEEPALIVE_CYCLES = (IDLE_ROUNDS - 2) * ROUND_CYCLES
SETTLE_CYCLES = 6 * ROUND_CYCLES

# Bench modules compiled into every top-level build, and the modules whose signals
# are public to VPI
TOP_MONITORS = [REPO / "dv" / "bfm" / "ovf_mf_crossing_mon.sv"]
TOP_PUBLIC_MODULES = ["ovf_top", "ovf_mf_crossing_mon"]

# Deployed register values (interface specification, section Deployed values)
DEPLOYED_NORM_SHIFT = 12
DEPLOYED_GAIN = 1.5
DEPLOYED_MF_SHIFT = 8


def reg(name):
    return R["REG_" + name]


def counter(index_name):
    return R["REG_CNT_BASE"] + 4 * R[index_name]


# ============================================================================
# Bench
# ============================================================================
class Bench:
    """DUT, bus models, monitors and the reference model of one test.

    The trial monitor wakes Python on most clock edges while trials flow, so
    it runs only inside the window given to watch_trials().
    """

    def __init__(self, dut, seed=1, axi=None, source_gaps=0.0):
        self.dut = dut
        self.seed = seed
        self.ledger = None
        self.model = TopModel(TEST_SIZE, Config(), seed)
        self.apb = ApbMaster(dut, dut.clk)
        self.source = AxisSource(dut, dut.clk, seed, gap_rate=source_gaps)
        self.axi = AxiWriteSlave(dut, dut.clk, seed, **(axi or {}))
        self.triggers = TriggerMonitor(dut, dut.clk)
        self.jobs = HandshakeMonitor(dut, dut.clk, "dec_job",
                                     ("slot", "res", "rnd", "epoch", "beams", "blank", "gap",
                                      "cfg"))
        self.job_writes = WriteMonitor(dut, dut.clk, "dec_jb", ("slot", "beam", "word", "data"))
        self.trials = HandshakeMonitor(dut, dut.clk, "eng_tr",
                                       ("mark", "beam", "trial", "value", "res", "rnd", "epoch",
                                        "warm", "since_gap"))
        self.crossings = CrossingMonitor(dut, dut.clk)
        self.trig_threshold = {0: R["RST_THRESH"] >> R["THR_TRIG_LSB"]}
        self.round_cycle = {}
        self.time_cycle = {}               # cycle at which the round of each time was sent
        self.period = ROUND_CYCLES
        self.sent_packets = 0
        self.register_events = []          # (cycle, name, value) of ring register writes
        self.latencies = []                # trigger latency of each pulse found, in rounds
        self.pulse_latency = {}            # id(pulse) -> latency in rounds, or None
        self.stalls = None                 # CNT_STALL at the last latency check
        self.stalls_cycle = None           # cycle of that read
        self.last_send_cycle = 0
        self.keepalives = 0                # late packets sent by drains
        self.longest_idle = 0              # longest stretch of idle input between packets
        dut.test_en.value = 0
        self._track_packet_ends()

    async def start(self, monitors=True):
        # Start rst_n high and the clock low, so that reset is a real falling edge and the
        # first rising clock edge comes after it.
        self.dut.rst_n.value = 1
        self.dut.clk.value = 0
        await Timer(1, unit="ps")
        Clock(self.dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2 + 1).start(
            start_high=False)
        await self.reset()
        if monitors:
            self.start_monitors()

    @property
    def model(self):
        return self._model

    @model.setter
    def model(self, model):
        # A fresh model after a reset in traffic gets a fresh ledger, as its rounds,
        # jobs and clusters count from zero again.
        self._model = model
        self.ledger = ClusterLedger(model)
        self.round_sent = {}
        self.idle_rounds = set()           # model round indices closed by idle input
        self.packet_end = None             # cycle at which the last packet ended
        self.last_idle_close = None        # due cycle of the last idle close fed to the model

    def _track_packet_ends(self):
        send_packet, send_beat = self.source.send_packet, self.source.send_beat

        async def packet(beats):
            await send_packet(beats)
            self.packet_end = cycle()

        async def beat(tdata, tlast):
            await send_beat(tdata, tlast)
            if tlast:
                self.packet_end = cycle()

        self.source.send_packet, self.source.send_beat = packet, beat

    def start_monitors(self):
        for monitor in (self.triggers, self.jobs, self.job_writes, self.axi, self.crossings):
            cocotb.start_soon(monitor.run())

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        await wait_cycles(cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    def watch_trials(self, first_round, rounds):
        """Record eng_tr_* from the sending of first_round for the given rounds."""
        async def window():
            while first_round not in self.round_cycle:
                await wait_cycles(self.period)
            stop = self.round_cycle[first_round] + rounds * self.period
            await self.trials.run(stop_cycle=stop)
        cocotb.start_soon(window())

    # ------------------------------------------------------------------------
    # Configuration
    # ------------------------------------------------------------------------
    async def setup_dma(self, log2=RING_LOG2):
        await self.apb.write(reg("DMA_BASE_LO"), RING_BASE & 0xFFFFFFFF)
        await self.apb.write(reg("DMA_BASE_HI"), RING_BASE >> 32)
        await self.apb.write(reg("DMA_CTRL"), 1 | (log2 << R["DMA_LOG2_LSB"]))

    async def write_read_index(self, index):
        await self.apb.write(reg("DMA_RD_IDX"), index & 0xFFFF)
        self.register_events.append((cycle() - 1, "rd", index & 0xFFFF))

    async def commit(self, config, wait=True):
        """Write the shadows and the plan bank, commit, and tell the model."""
        if config.plan_swap and config.plan is not None:
            await self.apb.write_list(config.plan.apb_writes())
        for name in SHADOWED:
            await self.apb.write(reg(name), config.regs[name])
        go = (1 << R["COMMIT_GO"]) | (int(config.plan_swap) << R["COMMIT_PLAN_SWAP"])
        trig = config.reg_field("THRESH", R["THR_TRIG_LSB"], 16)
        self.crossings.set_threshold(trig)
        await self.apb.write(reg("COMMIT"), go)
        self.sync_idle(cycle() - 1)
        self.model.commit(config)
        self.trig_threshold[config.epoch] = trig
        if wait:
            await self.wait_commit()

    async def wait_commit(self, limit_rounds=400):
        for _ in range(limit_rounds * 8):
            status = await self.apb.read(reg("STATUS"))
            if not status & (1 << R["STATUS_COMMIT_PENDING"]):
                return status
            await wait_cycles(ROUND_CYCLES // 8)
        raise AssertionError("commit did not complete")

    async def read_counter(self, name):
        return await self.apb.read(counter(name))

    async def read_stalls(self):
        """CNT_STALL, read for the latency checks of the run."""
        self.stalls = await self.read_counter("CNT_STALL")
        self.stalls_cycle = cycle()
        return self.stalls

    def input_rate_failure(self):
        """Why the run lies outside the input-rate condition of the latency bound, or None.

        The trigger latency bound holds only while the engine keeps up with the input,
        so every latency check also needs CNT_STALL = 0 over the whole run. A count read
        before the last round was sent cannot tell, and fails.
        """
        assert self.stalls is not None and self.stalls_cycle >= self.last_send_cycle, \
            "CNT_STALL was not read after the last round was sent"
        if self.stalls:
            return f"CNT_STALL {self.stalls}: the input was held back by a full job queue, " \
                   f"outside the input-rate condition of the {TRIGGER_BOUND_ROUNDS}-spectrum " \
                   f"latency bound"
        return None

    # ------------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------------
    async def send(self, data, first_seq=0, drop=(), rounds=None, period=None, seq_of=None,
                   feed_model=True):
        """Send rounds of data[round, beam] at the given period, feeding the model.

        drop holds (round, beam) pairs that are not sent.
        """
        period = self.period if period is None else period
        self.period = period
        rounds = range(data.shape[0]) if rounds is None else rounds
        start = cycle()
        for slot, index in enumerate(rounds):
            seq = seq_of(index) if seq_of else first_seq + index
            await wait_cycles(start + slot * period - cycle())
            self.round_cycle[index] = cycle()
            regs = self.model.config.regs
            self.time_cycle[(seq * regs["SPP"] + self.model.config.time_epoch) % (1 << 64)] = \
                cycle()
            for beam in range(N_BEAM):
                if (index, beam) in drop:
                    continue
                if feed_model:
                    self.sync_idle()
                await self.source.send_packet(spectrum_beats(beam, seq, data[index, beam]))
                if feed_model:
                    self.model.packet(beam, seq, data[index, beam])
                    self.note_rounds()
                self.sent_packets += 1
        self.last_send_cycle = cycle()

    def note_rounds(self):
        """Give every round the model has emitted since the last call the present cycle."""
        emitted = len(self.model.trace.rounds)
        for index in range(len(self.round_sent), emitted):
            self.round_sent[index] = cycle()

    async def drain(self, rounds=80):
        """Let the pipeline empty; the last partial RFI block stays held, as in the block.

        A late packet (the round before the open one, beam 0) every KEEPALIVE_CYCLES of
        idle input keeps the open round from closing, so that the drain leaves the
        rounds as the scenario sent them. A stretch that has already closed a round is
        left to go on closing rounds, because a packet behind the open round would then
        resynchronize.
        """
        await self.hold(rounds * self.period)

    async def hold(self, cycles):
        """Wait the given cycles, with the late packets of drain() on idle input."""
        end = cycle() + cycles
        while True:
            ingest = self.model.ingest
            quiet = self.packet_end is not None and ingest.open_seq is not None \
                and ingest.idle_closes == 0 and not ingest.after_idle
            wake = self.packet_end + KEEPALIVE_CYCLES if quiet else end
            if wake >= end:
                break
            await wait_cycles(wake - cycle())
            self.sync_idle()
            seq = (ingest.open_seq - 1) % SEQ_MOD
            await self.source.send_packet(spectrum_beats(0, seq, np.zeros(TEST_SIZE.n_chan)))
            self.model.packet(0, seq, np.zeros(TEST_SIZE.n_chan, dtype=np.int64))
            self.keepalives += 1
        await wait_cycles(end - cycle())
        self.sync_idle()

    async def idle(self, cycles):
        """Leave the input idle for the given cycles, the model closing rounds as due."""
        await wait_cycles(cycles)
        self.sync_idle()

    async def park(self, settle=SETTLE_CYCLES):
        """End an idle stretch with a packet for the open round, then let its closes land.

        The packet fills the first empty slot of the open round, so it neither closes a
        round nor resynchronizes, and the model can be compared once settle cycles
        have passed without an idle close.
        """
        assert settle + IDLE_MARGIN <= IDLE_ROUNDS * ROUND_CYCLES
        self.sync_idle()
        ingest = self.model.ingest
        beam = min(set(range(N_BEAM)) - set(ingest.slots))
        seq = ingest.open_seq
        data = np.zeros(TEST_SIZE.n_chan, dtype=np.int64)
        await self.source.send_packet(spectrum_beats(beam, seq, data))
        self.model.packet(beam, seq, data)
        self.note_rounds()
        self.sent_packets += 1
        await wait_cycles(settle)
        self.sync_idle()

    def sync_idle(self, now=None):
        """Give the model the idle closes due by now; return how many it closed.

        The k-th close of a stretch is due after (IDLE_ROUNDS + k - 1) round times of
        idle input. Each closed round is taken as sent at its due cycle.
        """
        if self.packet_end is None:
            return 0
        now = cycle() if now is None else now
        length = now - self.packet_end
        self.longest_idle = max(self.longest_idle, length)
        nearest = min(IDLE_FILL_MAX, max(1, round(length / ROUND_CYCLES) - IDLE_ROUNDS + 1))
        due = (IDLE_ROUNDS + nearest - 1) * ROUND_CYCLES
        assert abs(length - due) >= IDLE_MARGIN, \
            f"idle stretch of {length} cycles from cycle {self.packet_end} ends within " \
            f"{IDLE_MARGIN} cycles of idle close {nearest}, due after {due}"
        first = self.model.ingest.idle_closes
        closed = self.model.idle(length)
        emitted = len(self.model.trace.rounds)
        for offset in range(closed):
            index = emitted - closed + offset
            when = self.packet_end + (IDLE_ROUNDS + first + offset) * ROUND_CYCLES
            self.round_sent[index] = when
            self.idle_rounds.add(index)
            self.time_cycle[self.model.trace.rounds[index].time] = when
            self.last_idle_close = when
        if closed:
            self.dut._log.info("idle input for %d cycles from cycle %d, %d rounds closed "
                               "(%d in the stretch)", length, self.packet_end, closed,
                               first + closed)
        return closed

    def model_current(self):
        """The model holds every idle close due, and the last one has had time to land."""
        assert self.sync_idle() == 0, "an idle close came due while the model was compared"
        if self.last_idle_close is not None:
            assert cycle() - self.last_idle_close >= SETTLE_CYCLES, \
                f"model compared {cycle() - self.last_idle_close} cycles after an idle close"

    # ------------------------------------------------------------------------
    # Scoreboards
    # ------------------------------------------------------------------------
    def check_jobs(self):
        """Every spectrum enters dedispersion once per enabled resolution, with its samples."""
        self.model_current()
        self.dut._log.info("longest idle input %d cycles, %d late packets from drains, %d "
                           "rounds closed by idle input", self.longest_idle, self.keepalives,
                           len(self.idle_rounds))
        expected = [_job_key(j) for j in self.model.trace.jobs]
        observed = [(b["res"] if b["beams"] else 0, b["rnd"], b["epoch"], b["beams"], b["blank"],
                     b["gap"], b["cfg"]) for b in self.jobs.beats]
        assert observed == expected[:len(observed)], _first_difference(observed, expected)
        assert len(observed) >= len(expected) - 8, \
            f"{len(observed)} jobs seen, model queued {len(expected)}"
        self._check_job_samples()
        return len(observed)

    def _check_job_samples(self):
        """The job buffer holds the model's requantized samples when the job is queued."""
        words = TEST_SIZE.n_chan // 16
        buffer = {}
        writes = iter(self.job_writes.beats)
        pending = next(writes, None)
        for index, beat in enumerate(self.jobs.beats):
            while pending is not None and pending["cycle"] < beat["cycle"]:
                buffer[(pending["slot"], pending["beam"], pending["word"])] = pending["data"]
                pending = next(writes, None)
            job = self.model.trace.jobs[index]
            for beam in job.beams:
                packed = [buffer.get((beat["slot"], beam, word)) for word in range(words)]
                assert packed == _pack_samples(job.samples[beam]), \
                    f"job {index} (res {job.res}, round {job.rnd}) beam {beam}: samples differ"

    def check_trials(self):
        """Every warm trial block seen in the window equals the model's."""
        return compare_trials(self.trials.beats, self.model)[0]

    def check_triggers(self):
        self.model_current()
        compare_triggers(self.triggers.events, self.model)
        return len(self.triggers.events)

    def check_records(self, allow_drops=False):
        """Every record written equals the model's record of the same RECORD_SEQ."""
        self.model_current()
        assert not self.axi.protocol_errors, self.axi.protocol_errors
        assert not self.axi.data_bursts, f"{len(self.axi.data_bursts)} data bursts never got " \
                                         f"an address"
        assert not self.axi.addresses, f"{len(self.axi.addresses)} addresses never got data"
        expected = {r.seq: r for r in self.model.records}
        seqs = []
        for _, words, bresp in self.axi.bursts:
            record = Record.from_words(words)
            assert record.seq in expected, f"record {record.seq} not closed by the model"
            assert record == expected[record.seq], \
                f"record {record.seq}: {record}, model {expected[record.seq]}"
            seqs.append(record.seq)
        assert seqs == sorted(seqs), "records written out of order"
        if not allow_drops:
            assert len(seqs) == len(expected), \
                f"{len(seqs)} records written, model closed {len(expected)}"
        return len(seqs)

    def deadline(self, pulse_round):
        """Cycle by which a trigger for a pulse completed in pulse_round must come."""
        target = pulse_round + TRIGGER_BOUND_ROUNDS
        if target in self.round_cycle:
            return self.round_cycle[target]
        last = max(self.round_cycle)
        return self.round_cycle[last] + (target - last) * self.period

    async def check_pulses(self, pulses, trial_scale):
        """Pulses without a trigger within the bound that matches them in beam, DM and time.

        The latency of each pulse found, in spectra from the one that completes
        the pulse at the trigger's resolution, goes to self.latencies, and the
        largest is logged with CNT_STALL, which input_rate_failure judges.
        """
        await self.read_stalls()
        misses = []
        self.latencies = []
        self.pulse_latency = {}
        for pulse in pulses:
            latency = None
            for event in self.triggers.events:
                if event["beam"] != pulse.beam:
                    continue
                done = completing_round(pulse, event["res"])
                if done not in self.round_cycle:
                    continue
                if pulse_matches(event, pulse, trial_scale) and \
                        self.round_cycle[done] <= event["cycle"] <= self.deadline(done):
                    rounds = (event["cycle"] - self.round_cycle[done]) / self.period
                    latency = rounds if latency is None else min(latency, rounds)
            self.pulse_latency[id(pulse)] = latency
            if latency is None:
                misses.append(pulse)
            else:
                self.latencies.append(latency)
        self.dut._log.info("largest trigger latency %.1f spectra over %d of %d pulses, "
                           "CNT_STALL %d", max(self.latencies, default=0.0),
                           len(self.latencies), len(pulses), self.stalls)
        return misses

    async def check_trigger_latency(self):
        """Every trigger within the bound of the round of its cluster's peak point.

        A cluster triggers at or after its first trigger-threshold crossing, and
        its peak is the crossing that the trigger answers. Each block trigger is
        paired in order with the model's trigger of the same payload. Returns the
        largest latency in spectra and fails on a trigger later than
        TRIGGER_BOUND_ROUNDS, on a peak whose round was never sent, or on CNT_STALL
        other than zero.
        """
        await self.read_stalls()
        cycles = {}
        for event in self.triggers.events:
            key = tuple(event[name] for name in ("beam", "res", "trial", "width", "snr", "time"))
            cycles.setdefault(key, []).append(event["cycle"])
        late, worst = [], 0.0
        for trigger in self.model.triggers:
            key = (trigger.beam, trigger.res, trigger.trial, trigger.width, trigger.snr,
                   trigger.time)
            assert cycles.get(key), f"no block trigger for the model's {trigger}"
            assert trigger.peak_time in self.time_cycle, \
                f"peak at time {trigger.peak_time} of a round never sent"
            rounds = (cycles[key].pop(0) - self.time_cycle[trigger.peak_time]) / self.period
            worst = max(worst, rounds)
            if rounds > TRIGGER_BOUND_ROUNDS:
                late.append((trigger, rounds))
        self.dut._log.info("largest latency after a cluster's peak %.1f spectra over %d "
                           "triggers, %d late, CNT_STALL %d", worst, len(self.model.triggers),
                           len(late), self.stalls)
        assert not late, f"{len(late)} triggers later than {TRIGGER_BOUND_ROUNDS} spectra " \
                         f"after their peak, first {late[0]}"
        stalled = self.input_rate_failure()
        assert not stalled, stalled
        return worst

    async def check_crossings(self):
        """Fail on a breach of the third invariant (see crossing_failures) or on CNT_STALL."""
        failures = await self.crossing_failures()
        assert not failures, f"{len(failures)} breaches of the third invariant, first " \
                             f"{failures[0]}"
        stalled = self.input_rate_failure()
        assert not stalled, stalled

    async def crossing_failures(self):
        """Every breach of the third invariant (see crossing_breaches), errors first."""
        errors, overdue = await self.crossing_breaches()
        return errors + overdue

    async def crossing_breaches(self):
        """Third invariant: a trigger follows every trigger-threshold crossing within the bound.

        Every live S/N at or above the THRESH.TRIG of its epoch at the matched
        filter's output must equal the model's, and the model's crossings of the
        jobs whose end markers have passed the matched filter must all be seen.
        Each crossing is charged to the model's point that holds it (see
        holding_point) and so to that point's cluster after every merge. The
        cluster's trigger, paired with the block's trigger of the same payload,
        must come before round R + TRIGGER_BOUND_ROUNDS is sent, R being the
        crossing's round. Logs the figures and returns (errors, overdue), so that a
        scenario can log its own figures before it fails. overdue holds the crossings
        whose cluster's trigger equals the model's but comes after that round, and
        errors every other breach. CNT_STALL is read and logged with them, and
        input_rate_failure judges it.
        """
        await self.read_stalls()
        self.model_current()
        monitor = self.crossings
        assert monitor.running, "the crossing monitor was never started"
        width = len(self.dut.mf_snr)
        assert width == SNR_W, f"mf_snr has {width} bits, the specification gives {SNR_W}"
        model, ledger = self.model, self.ledger
        jobs = model.trace.jobs
        marks = [event for event in monitor.events if event["mark"]]
        assert len(marks) <= len(jobs), \
            f"{len(marks)} end markers at the matched filter, the model queued {len(jobs)} jobs"
        for index, (event, job) in enumerate(zip(marks, jobs)):
            assert not job.beams or (event["res"], event["rnd"]) == (job.res, job.rnd), \
                f"end marker {index} at the matched filter for x{1 << event['res']} round " \
                f"{event['rnd']}, model job x{1 << job.res} round {job.rnd}"
        done = {(job.res, job.rnd) for job in jobs[:len(marks)] if job.beams}

        # model steps of every stream, and the crossings of the jobs done
        steps, previous_step, newest = {}, {}, {}
        for block, out in zip(model.trace.blocks, model.trace.mf):
            key = (block.beam, block.res, block.rnd)
            steps[key] = (out, block.epoch)
            previous_step[key] = newest.get((block.beam, block.res))
            newest[(block.beam, block.res)] = key
        expected, live_trials = {}, 0
        for key, (out, epoch) in steps.items():
            if key[1:] not in done or not out.live:
                continue
            live_trials += len(out.snr)
            for trial in np.nonzero(out.snr >= self.trig_threshold[epoch])[0]:
                expected[key + (int(trial),)] = int(out.snr[trial])
        beats = monitor.live_beats()
        assert beats >= live_trials, \
            f"{beats} live trials at the matched filter, the model has {live_trials}"

        observed = {}
        for event in monitor.events:
            key = (event["beam"], event["res"], event["rnd"], event["trial"])
            if event["mark"] or key[1:3] not in done:
                continue
            threshold = self.trig_threshold.get(event["epoch"])
            assert threshold is not None, f"crossing {key} in epoch {event['epoch']}, never " \
                                          f"committed"
            if event["snr"] >= threshold:
                observed[key] = event["snr"]
        wrong = [f"{_crossing_name(key)}: S/N {observed[key] / SNR_ONE:.2f}, model "
                 + (f"{expected[key] / SNR_ONE:.2f}" if key in expected else "below THRESH.TRIG")
                 for key in sorted(observed) if observed[key] != expected.get(key)]
        wrong += [f"{_crossing_name(key)}: model S/N {expected[key] / SNR_ONE:.2f}, "
                  f"not seen at the matched filter" for key in sorted(set(expected) - set(observed))]

        # the cluster of every crossing and its trigger
        fired = {}
        for index, order in enumerate(ledger.trigger_cluster):
            fired.setdefault(ledger.final(order), index)
        trigger_cycles = self._paired_trigger_cycles()
        late, overdue, pending, worst = [], [], 0, None
        for key in sorted(observed):
            step, trial = key[:3], key[3]
            rnd = key[2]
            name = f"{_crossing_name(key)} S/N {observed[key] / SNR_ONE:.2f}"
            holder = holding_point(steps, previous_step, ledger.point_cluster, step, trial)
            if holder is None:
                late.append(f"{name}: no point of the model holds it")
                continue
            cluster = ledger.final(ledger.point_cluster[holder])
            name += f", cluster {cluster}"
            if rnd not in self.round_sent:
                late.append(f"{name}: round {rnd} was never sent")
                continue
            deadline = self.round_deadline(rnd)
            index = fired.get(cluster)
            if index is None:
                if model.clusterer.newest is not None and \
                        model.clusterer.newest >= rnd + TRIGGER_BOUND_ROUNDS:
                    late.append(f"{name}: the model's cluster never triggered")
                else:
                    pending += 1
                continue
            when = trigger_cycles[index]
            if when is None:
                late.append(f"{name}: no trigger on trig_* for the model's {model.triggers[index]}")
                continue
            latency = (when - self.round_sent[rnd]) / self.period
            worst = latency if worst is None else max(worst, latency)
            if when > deadline:
                overdue.append(f"{name}: trigger {latency:.1f} spectra after round {rnd}")
        self.dut._log.info("third invariant: %d crossings of THRESH.TRIG at the matched filter "
                           "in %d jobs, %d live trials, %d differ from the model, %d without a "
                           "trigger in time, %d not yet due, largest latency after a crossing "
                           "%s spectra, CNT_STALL %d", len(observed), len(done), beats,
                           len(wrong), len(late) + len(overdue), pending,
                           "-" if worst is None else f"{worst:.1f}", self.stalls)
        for line in wrong[:20] + late[:20] + overdue[:20]:
            self.dut._log.error("%s", line)
        self.crossing_figures = (len(observed), worst)
        return wrong + late, overdue

    def round_deadline(self, rnd):
        """Cycle at which round index rnd + TRIGGER_BOUND_ROUNDS was, or would be, emitted."""
        target = rnd + TRIGGER_BOUND_ROUNDS
        if target in self.round_sent and target not in self.idle_rounds:
            return self.round_sent[target]
        return self.round_sent[rnd] + TRIGGER_BOUND_ROUNDS * self.period

    def _paired_trigger_cycles(self):
        """Cycle of the block trigger of each model trigger, paired in order by payload."""
        cycles = {}
        for event in self.triggers.events:
            key = tuple(event[name] for name in ("beam", "res", "trial", "width", "snr", "time"))
            cycles.setdefault(key, []).append(event["cycle"])
        paired = []
        for trigger in self.model.triggers:
            key = (trigger.beam, trigger.res, trigger.trial, trigger.width, trigger.snr,
                   trigger.time)
            paired.append(cycles[key].pop(0) if cycles.get(key) else None)
        return paired

    def check_accuracy(self, pulses, trial_scale, slack=48, until=None):
        """Pulses whose reported point is off by more than one trial or one sample.

        The reported point of a pulse is the record of its beam and time with the
        highest S/N, or the trigger where its cluster has not closed by the end of
        the run. Its DM must be within one trial, and its time within one sample of
        its resolution, of the injected pulse. Where the plan's trials are closer
        than one sample of delay, one sample of delay counts as the trial, as in
        pulse_matches. until maps id(pulse) to a time from which no record or
        trigger belongs to that pulse (see next_arrivals).
        """
        wrong, errors = [], []
        for pulse in pulses:
            limit = until.get(id(pulse)) if until else None
            best = reported_point(self.model, pulse, trial_scale, slack, limit)
            if best is None:
                wrong.append((pulse, "no record or trigger"))
                continue
            step = 1 << best.res
            trial_error = best.trial - pulse.dm_delay / step / trial_scale
            time_error = (best.time - completing_round(pulse, best.res)) / step
            errors.append((abs(trial_error), abs(time_error)))
            if abs(trial_error) > max(1.0, 1.0 / trial_scale) or abs(time_error) > 1.0:
                wrong.append((pulse, f"x{step} trial {best.trial} ({trial_error:+.2f}), "
                                     f"time {best.time} ({time_error:+.2f} samples)"))
        if hasattr(self, "dut"):
            self.dut._log.info("largest error of a reported point %.2f trials and %.2f samples "
                               "over %d of %d pulses", max((e[0] for e in errors), default=0.0),
                               max((e[1] for e in errors), default=0.0), len(errors),
                               len(pulses))
        return wrong

    def unmatched_triggers(self, pulses, trial_scale):
        """Triggers that match no pulse (false triggers)."""
        return [t for t in self.triggers.events
                if not any(pulse_matches(t, p, trial_scale) for p in pulses)]


# ============================================================================
# Helpers
# ============================================================================
def _job_key(job):
    beams = _mask(job.beams)
    return (job.res if beams else 0, job.rnd, job.epoch, beams,
            _mask(b for b in job.blank if job.blank[b]),
            _mask(b for b in job.gap if job.gap[b]), int(job.cfg))


def _pack_samples(samples):
    words = []
    for start in range(0, len(samples), 16):
        word = 0
        for index, sample in enumerate(samples[start:start + 16]):
            word |= (int(sample) & 0xF) << (4 * index)
        words.append(word)
    return words


def _mask(beams):
    mask = 0
    for beam in beams:
        mask |= 1 << beam
    return mask


def _signed(raw, width=TEST_SIZE.state_w):
    return raw - (1 << width) if raw >> (width - 1) else raw


def compare_trials(beats, model):
    """Compare every complete trial block of beats with the model's warm trials.

    Returns the blocks compared and the blocks seen.
    """
    expected = model.warm_trials()
    blocks = {}
    for beat in beats:
        if beat["mark"]:
            continue
        key = (beat["beam"], beat["res"], beat["rnd"])
        blocks.setdefault(key, {})[beat["trial"]] = (_signed(beat["value"]), beat["warm"])
    compared = 0
    for key, trials in blocks.items():
        if len(trials) != N_DM:
            continue
        warm = all(w for _, w in trials.values())
        if key in expected:
            assert warm, f"block {key} not warm, model warm"
            values = expected[key]
            for trial, (observed, _) in trials.items():
                assert observed == values[trial], \
                    f"trial {trial} of {key}: {observed}, model {values[trial]}"
            compared += 1
        else:
            assert not warm, f"block {key} warm, model not warm"
    return compared, len(blocks)


def compare_triggers(events, model):
    """The trigger events equal the model's, in any order."""
    observed = Counter((t["beam"], t["res"], t["trial"], t["width"], t["snr"], t["time"])
                       for t in events)
    expected = Counter((t.beam, t.res, t.trial, t.width, t.snr, t.time)
                       for t in model.triggers)
    assert observed == expected, f"triggers differ: extra {observed - expected}, " \
                                 f"missing {expected - observed}"


def _first_difference(observed, expected):
    for index, (a, b) in enumerate(zip(observed, expected)):
        if a != b:
            return f"job {index}: observed {a}, model {b}"
    return "length differs"


def _crossing_name(key):
    beam, res, rnd, trial = key
    return f"beam {beam} x{1 << res} trial {trial} round {rnd}"


def holding_point(steps, previous_step, points, step, trial):
    """The model's point that holds a crossing at trial of step, as a point key, or None.

    A crossing that is not a point lies below a neighbour over DM or below the
    same trial at the stream's previous step, either of which fails the peak
    finder's tests. The walk goes to the lower trial while it is at least as
    high, to the higher trial while that is strictly higher, and otherwise to
    the previous step while it was higher. Each move goes to an S/N at least as
    high, so it ends at a point of the model or, where the model's peak finder
    disagrees with its own tests, at a trial that is none.
    """
    while True:
        key = step + (trial,)
        if key in points:
            return key
        out = steps[step][0]
        snr = out.snr
        if trial > 0 and snr[trial - 1] >= snr[trial]:
            trial -= 1
        elif trial < len(snr) - 1 and snr[trial + 1] > snr[trial]:
            trial += 1
        elif out.previous is not None and out.previous[trial] > snr[trial] \
                and previous_step.get(step) is not None:
            step = previous_step[step]
        else:
            return None


class ClusterLedger:
    """Cluster of every point and every trigger of the model's clusterer.

    A cluster is named by its opening order. A merge keeps the cluster opened
    first, so final() follows a cluster's name through the merges it went into.
    """

    def __init__(self, model):
        clusterer = model.clusterer
        self.clusterer = clusterer
        self.point_cluster = {}       # (beam, res, rnd, trial) -> cluster that took the point
        self.merged_into = {}
        self.trigger_cluster = []     # cluster of each model trigger
        self.trigger_round = []       # newest processed round as each trigger was raised
        take, fire = clusterer.point, clusterer._trigger

        def point(new, config):
            before = {c.order: c.members for c in clusterer.slots[new.beam]}
            take(new, config)
            after = clusterer.slots[new.beam]
            holder = [c for c in after if before.get(c.order) != c.members]
            assert len(holder) == 1, f"point {new} taken by {len(holder)} clusters"
            holder = holder[0]
            if holder.order in before:
                kept = {c.order for c in after}
                for gone in before:
                    if gone not in kept:
                        self.merged_into[gone] = holder.order
            self.point_cluster[(new.beam, new.res, new.rnd, new.trial)] = holder.order

        def trigger(cluster, config):
            count = len(clusterer.triggers)
            fire(cluster, config)
            if len(clusterer.triggers) > count:
                self.trigger_cluster.append(cluster.order)
                self.trigger_round.append(clusterer.newest)

        clusterer.point = point
        clusterer._trigger = trigger

    def final(self, order):
        while order in self.merged_into:
            order = self.merged_into[order]
        return order


def _field(event, name):
    return event[name] if isinstance(event, dict) else getattr(event, name)


def completing_round(pulse, res):
    """Last base round of the resolution-res sample that holds the pulse's end."""
    step = 1 << res
    return (pulse.last_round // step) * step + step - 1


def pulse_matches(event, pulse, trial_scale):
    """Beam, DM within one trial and time within one sample, at the event's resolution.

    event is a trigger (dict or model Trigger) or a Record. trial_scale is
    the full-band delay of one trial in base samples (max_delay / (N_DM - 1)).
    """
    res = _field(event, "res")
    step = 1 << res
    expected_trial = pulse.dm_delay / step / trial_scale
    tolerance = max(1.0, 1.0 / trial_scale)
    return (_field(event, "beam") == pulse.beam
            and abs(_field(event, "trial") - expected_trial) <= tolerance
            and abs(_field(event, "time") - completing_round(pulse, res)) <= step)


def arrival_round(pulse):
    """First round of the pulse at the top of the band."""
    return int(np.floor(pulse.t_end - pulse.width - pulse.dm_delay))


def next_arrivals(pulses, n_rounds):
    """id(pulse) -> arrival round of the next pulse of its beam, or n_rounds.

    A wide pulse's search window can reach the next pulse of its beam, so a
    scenario judges each pulse on the input and the events before that round.
    """
    limits = {}
    for pulse in pulses:
        later = [arrival_round(other) for other in pulses
                 if other.beam == pulse.beam and other.t_end > pulse.t_end]
        limits[id(pulse)] = min(later, default=n_rounds)
    return limits


def reported_point(model, pulse, trial_scale, slack=48, limit=None):
    """The record or trigger of the model that stands for the pulse, or None.

    It is the record of the pulse's beam and time with the highest S/N, or the
    trigger where no record has closed. limit is a time from which no record or
    trigger belongs to the pulse.
    """
    found = [r for r in model.records if event_near(r, pulse, slack)
             and (limit is None or r.time < limit)]
    # Where pulses of one beam end together, take the cluster that spans this one.
    # DELAY_MIN and DELAY_MAX count base-resolution trials (d x 2^res), not samples.
    target = pulse.dm_delay / trial_scale
    spanning = [r for r in found
                if r.delay_min - LINK_DELAY <= target <= r.delay_max + LINK_DELAY]
    found = spanning or found
    if not found:
        found = [t for t in model.triggers if event_near(t, pulse, slack)
                 and (limit is None or t.time < limit)]
    return max(found, key=lambda r: r.snr, default=None)


def event_near(event, pulse, slack=48):
    """The event lies in the pulse's beam and time, whatever its DM."""
    end = pulse.last_round
    return (_field(event, "beam") == pulse.beam
            and -slack <= _field(event, "time") - end <= slack + pulse.width)


def config_for(plan, beams=0xF, resolutions=0x7, settle=16, cand=7.0, trig=10.0, **regs):
    """Deployed configuration with thresholds in S/N, and the plan's tables for its gain."""
    config = Config(plan=for_gain(plan, DEPLOYED_GAIN), plan_swap=True)
    config.regs.update({
        "BEAM_EN": beams,
        "RES_EN": resolutions,
        "NORM_CTRL": (0x60 << R["NORM_CLIP_LSB"]) | DEPLOYED_NORM_SHIFT,
        "REQ_CTRL": (1 << R["REQ_ZERO_DM"]) | q88(DEPLOYED_GAIN),
        "RFI_CTRL": (0x060 << R["RFI_CHAN_THR_LSB"]) | 0x1 | (3 << R["RFI_SK_M_LSB"]),
        "MF_CTRL": (settle << R["MF_SETTLE_LSB"]) | (0x40 << R["MF_CLIP_LSB"])
                   | DEPLOYED_MF_SHIFT,
        "THRESH": (q88(trig) << R["THR_TRIG_LSB"]) | q88(cand),
        "CLUSTER_CTRL": (16 << R["CLU_HOLD_LSB"]) | (LINK_DELAY << R["CLU_LINK_DM_LSB"]) | 8,
    })
    for name, number in regs.items():
        config.regs[name.upper()] = number
    return config


def for_gain(plan, gain):
    """The plan with SEED and FACTOR for requantized noise of variance gain^2."""
    if plan is None:
        return None
    noise_var = gain * gain
    seed, factor = mf_tables(plan.delays, noise_var, True, noise_var / ZERO_DM_STEPS)
    return replace(plan, seed=seed, factor=factor)


def q88(snr):
    return min(0xFFFF, int(round(snr * SNR_ONE)))


def noise_rounds(n_rounds, freqs, pulses=(), seed=1):
    return make_spectra(n_rounds, N_BEAM, freqs, pulses, seed)


def live_round(plan, res, settle=16):
    """First round at which every stream of resolution res is searched after a blank at 0."""
    return (plan.warmup + 32 + settle + 1) << res


# ============================================================================
# Scenarios
# ============================================================================
def pulse_scenario(seed=1, n_rounds=1100, max_delay=127, start=620, spacing=110):
    """Full-range plan and one pulse per beam every spacing rounds from start."""
    rng = np.random.default_rng(seed)
    plan = compile_plan(max_delay=max_delay)
    pulses = []
    for t_end in range(start, n_rounds - 80, spacing):
        for beam in range(N_BEAM):
            width = float(rng.choice([1, 2, 3, 4, 6, 8, 12]))
            delay = float(rng.uniform(4.0, max_delay - 4.0))
            pulses.append(Pulse(beam, delay, width, t_end + beam * 7 + rng.uniform(0, 1),
                                float(rng.uniform(16, 24))))
    data = noise_rounds(n_rounds, plan.freqs, pulses, seed)
    return plan, pulses, data


def boundary_scenario(seed=41, start=420, spacing=120):
    """Pulses placed to straddle the sample boundaries of resolutions 1 and 2."""
    plan = compile_plan(max_delay=31)
    shapes = [
        (20.0, 48.0, 1, 18.0),      # x2 box 24, edges mid-sample
        (12.0, 96.0, 2, 18.0),      # x4 box 24, edges mid-sample
        (50.0, 2.0, 1, 18.0),       # beyond the x1 range, split over two x2 samples
        (100.0, 4.0, 2, 18.0),      # beyond the x2 range, split over two x4 samples
    ]
    pulses, placed = [], []
    for slot in range(2):
        for beam, (delay, width, res, snr) in enumerate(shapes):
            step = 1 << res
            boundary = ((start + slot * spacing + 9 * beam) // step) * step
            # the end falls in the middle of a sample of resolution res
            t_end = boundary + step / 2 + 0.5 * slot
            pulses.append(Pulse(beam, delay, width, t_end, snr))
            placed.append(res)
    n_rounds = start + 2 * spacing + 80
    data = noise_rounds(n_rounds, plan.freqs, pulses, seed)
    return plan, pulses, placed, data


def burst_scenario(seed=51, n_rounds=700, start=420, spacing=120):
    """Broadband bursts at DM 0 laid over real dispersed pulses."""
    plan = compile_plan()
    rng = np.random.default_rng(seed)
    pulses = []
    bursts = []
    for slot, t_end in enumerate(range(start, n_rounds - 100, spacing)):
        for beam in range(N_BEAM):
            delay = float(rng.uniform(20.0, 110.0))
            end = t_end + 5 * beam + 0.3
            pulses.append(Pulse(beam, delay, 2.0, end, 20.0))
            # the burst lands inside the pulse's sweep
            bursts.append((beam, int(end - delay / 2), 2, 3.0 + 9.0 * slot))
    data = noise_rounds(n_rounds, plan.freqs, pulses, seed).astype(np.float64)
    n_chan = data.shape[2]
    slope = np.linspace(0.6, 1.4, n_chan)
    for index, (beam, first, length, sigma) in enumerate(bursts):
        shape = slope if index % 2 else np.ones(n_chan)
        data[first:first + length, beam, :] += 8.0 * sigma * shape
    return plan, pulses, bursts, np.clip(data, 0, 255).astype(np.int64)


class DmaChecker:
    """Host-ring rules checked on the bursts, responses and register writes seen."""

    def __init__(self, base, log2, burst_words):
        self.model = DmaModel(base=base, log2=log2, enabled=True)
        self.burst_words = burst_words
        self.most_outstanding = 0
        self.errors = []
        self.issues = []            # (cycle, bursts outstanding after it) of every address

    def replay(self, aw_events, b_events, register_events):
        # a register write takes effect in its first access cycle, one before PREADY, and
        # the DMA sees it from the next cycle
        events = [(c, 0, "aw", a) for c, a in aw_events]
        events += [(c, 1, "b", r) for c, r in b_events]
        events += [(c, 2, name, v) for c, name, v in register_events]
        outstanding = 0
        issued = 0
        for when, _, kind, payload in sorted(events, key=lambda e: (e[0], e[1])):
            if kind == "rd":
                self.model.rd_idx = payload
            elif kind == "clear":
                self.model.clear_error()
            elif kind == "aw":
                if self.model.ring_full():
                    self.errors.append(f"cycle {when}: burst issued into a full ring")
                words = self.burst_words[issued] if issued < len(self.burst_words) else []
                issued += 1
                expected = self.model.burst(words)
                if payload != expected:
                    self.errors.append(f"cycle {when}: address {payload:#x}, expected "
                                       f"{expected:#x}")
                outstanding += 1
                self.most_outstanding = max(self.most_outstanding, outstanding)
                self.issues.append((when, outstanding))
            else:
                outstanding -= 1
                self.model.response(payload)
        return self.model
