import cocotb

from tb import TEST_TIMEOUT_US, assert_fault_free, setup, unsigned
from uk_ls_model import Program

LATENCY_TARGET = 8


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_perf_throughput(dut):
    # Three in-step replicas and a ready sink: epochs of four 16-beat packets.
    epochs = 24
    program = Program(501, epochs, packets=(4, 4), beats=(16, 16))
    tb = await setup(dut, seed=501, program=program)
    stalls = [0] * 3
    watching = [False]

    def count_stalls(cycle):
        if not watching[0]:
            return
        ready = unsigned(tb.signal("in_tready"))
        valid = unsigned(tb.signal("in_tvalid"))
        for replica in range(3):
            if valid >> replica & 1 and not ready >> replica & 1:
                stalls[replica] += 1

    tb.cycle_hooks.append(count_stalls)
    first, last = 4, epochs - 4
    start_index = len(program.stream(1, first - 1))
    end_index = len(program.stream(1, last)) - 1
    while len(tb.egress) <= start_index:
        await tb.cycles(1)
    watching[0] = True
    while len(tb.egress) <= end_index:
        await tb.cycles(1)
    watching[0] = False
    await tb.finish()
    assert_fault_free(tb)

    beats = end_index - start_index
    cycles = tb.egress_cycles[end_index] - tb.egress_cycles[start_index]
    markers = last - first + 1
    rate = beats / cycles
    floor = beats / (beats + markers)
    tb.log.info(f"throughput: {beats} beats in {cycles} cycles ({rate:.4f} beats per cycle) over {markers} "
                f"markers, target at least {floor:.4f} (one beat per cycle, one cycle per marker); "
                f"ingress stalls per replica {stalls}")
    assert cycles <= beats + markers, f"{beats} beats and {markers} markers took {cycles} cycles"
    for replica, count in enumerate(stalls):
        assert count <= markers, f"replica {replica} stalled {count} cycles over {markers} markers"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_perf_latency(dut):
    # A and B present a beat and wait; C's beat is the last. Measured from the edge that
    # first samples C's beat valid to the edge that first samples the egress valid.
    program = Program(502, 6, packets=(2, 3), beats=(1, 3))
    tb = await setup(dut, seed=502, program=program)
    for replica in tb.replicas:
        replica.budget = 0
    worst = 0
    samples = []
    total = len(program.stream(1))
    while len(tb.egress) < total:
        measured = tb.replicas[2].stream.peek()
        for replica in tb.replicas[:2]:
            replica.budget = 1
        await tb.cycles(12)
        serial = tb.replicas[2].sent
        tb.replicas[2].budget = 1
        index = len(tb.egress)
        if getattr(measured, "marker", 1) or tb.replicas[2].stream.epoch == 0:
            await tb.cycles(20)
            continue
        for _ in range(40):
            await tb.cycles(1)
            if len(tb.egress_valid_rise) > index:
                break
        assert len(tb.egress_valid_rise) > index, f"beat {index} not at the egress 40 cycles after the last replica"
        latency = tb.egress_valid_rise[index] - tb.replicas[2].first_valid[serial]
        samples.append(latency)
        worst = max(worst, latency)
        await tb.cycles(4)
    for replica in tb.replicas:
        replica.budget = None
    await tb.finish()
    assert_fault_free(tb)
    tb.log.info(f"latency from the last replica's beat to the egress: worst {worst} cycles over "
                f"{len(samples)} beats, target at most {LATENCY_TARGET}")
    assert samples, "no beat measured"
    assert worst <= LATENCY_TARGET
