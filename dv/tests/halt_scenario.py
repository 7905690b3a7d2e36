"""Halts of a channel with a commit pending and of one with a guard window open, then a restart and commits."""

from dataclasses import replace
from pathlib import Path

from top_scenario import (CYCLES_PER_TICK, OBS_RING_BASE, OBS_RING_SIZE, Chain, EpochGrid, Script, arguments,  # noqa
                          make_samples, plan_channel, regs, save_units, truth_ram)
from rcfg_scenario import READY_MARGIN, bank_of, loop_gains, status_reads
from lfg_model.rcfg import (CMD_COMMIT, CMD_GUARDED, GUARD_CFG, HALT_STATUS, OUTCOME_ABORTED, RCFG_STATE, RESULT,
                            STATUS_ABORTED, STATUS_BANK, STATUS_CHECKED, STATUS_DONE, STATUS_ENGINE,
                            STATUS_HALTED, CommitPlan)

PLAIN = 4
GUARDED = 9
FIRST_EPOCHS = 3
SECOND_EPOCHS = 5
GUARD_LEN = 255
GUARD_STAMP = 150
HALT_AFTER_WINDOW = 120
# Blocks from the last epoch tick before the halt to the halt
GRID_MARGIN = 120
PLAIN_SPACING = 12000
SECOND_GUARD = 120

EPOCH_CTRL = 0x400
NEXT_INDEX = 0x418
TIME_STATUS = 0x014
CHAN_STATUS = 0x118
CHAN_ENABLE = 0x11C
ERROR_STATUS = 0x128
ERROR_ENABLE = 0x12C
CHAN_PENDING0 = 0x140
CHAN_MASK0 = 0x150
IRQ_CHANNEL = 1 << 3
IRQ_ERROR = 1 << 5
IRQ_CHECKED = IRQ_CHANNEL | IRQ_ERROR
STICKY = 0x7F00
RCFG_BUSY = 0xFFF
UNIT_WAIT = 600_000


def guard_bank(plan):
    """20 ms integration keeps the first new integration far beyond the halt."""
    return bank_of(plan, loop=loop_gains(plan.loop, "bpsk1", 20.0))


def plain_bank(plan, far_target):
    """With far_target the commit also goes to 20 ms integration, so that a bit start can put p_t 19 periods
    after p0 and a channel that runs on slowly still has the commit pending when it overruns."""
    if far_target:
        return bank_of(plan, spacing=PLAIN_SPACING, loop=guard_bank(plan).loop)
    return bank_of(plan, spacing=PLAIN_SPACING)


def shadow_of(plan, config):
    return replace(plan, engine=config.engine, mode=config.mode, spacing=config.spacing, code=config.code,
                   loop=config.loop)


def phase_one_plans(truth, bit_start, halt_block, cause, plain_start=None):
    plain = plan_channel(truth, "L1CA-A", chan=PLAIN, engine=0, block=8)
    guarded = plan_channel(truth, "L1CA-B", chan=GUARDED, engine=1, block=9)
    guarded = replace(guarded, loop=replace(guarded.loop, bit_start=bit_start))
    if plain_start is not None:
        plain = replace(plain, loop=replace(plain.loop, bit_start=plain_start))
    plain = replace(plain, stop_block=halt_block, stop_cause=cause,
                    commits=[CommitPlan(halt_block, plain_bank(plain, plain_start is not None))])
    guarded = replace(guarded, stop_block=halt_block, stop_cause=cause,
                      commits=[CommitPlan(GUARD_STAMP, guard_bank(guarded), guarded=True, guard_len=GUARD_LEN)])
    return [plain, guarded]


def run_chain(words, truth, grid, plans, last_block):
    chain = Chain(words, truth_ram(truth), grid, plans)
    chain.run(last_block)
    print(f"model: dump count checked at {chain.check_dump_count()} latches")
    return chain


def place_phase_one(words, truth, grid):
    """A bit start on p0 makes p0 the target period of the guarded commit, so its window opens one or two
    periods after the stamp. The 20 ms integrations it starts end long after the halt."""
    plans = phase_one_plans(truth, 0, GUARD_STAMP + 4000, 1)
    report = run_chain(words, truth, grid, plans[1:], GUARD_STAMP + 2).runs[GUARDED].commits[0]
    bit_start = report.p0 % 20
    plans = phase_one_plans(truth, bit_start, GUARD_STAMP + 4000, 1)
    report = run_chain(words, truth, grid, plans[1:], GUARD_STAMP + 400).runs[GUARDED].commits[0]
    if report.target != report.p0 or report.complete_block is None:
        raise SystemExit(f"guarded commit not placed on p0 ({report})")
    last_epoch = grid.tick(grid.first_index + FIRST_EPOCHS - 1) >> 9
    halt = max(report.complete_block + HALT_AFTER_WINDOW, last_epoch + GRID_MARGIN + 1)
    return bit_start, halt


def place_far_target(words, truth, grid, bit_start, halt):
    """A bit start for the plain channel that puts its target period 19 periods after p0."""
    plans = phase_one_plans(truth, bit_start, halt, 1, 0)
    free = replace(plans[0], stop_block=None)
    report = run_chain(words, truth, grid, [free], halt + 2).runs[PLAIN].commits[0]
    plain_start = (report.p0 + 19) % 20
    free = replace(phase_one_plans(truth, bit_start, halt, 1, plain_start)[0], stop_block=None)
    report = run_chain(words, truth, grid, [free], halt + 2).runs[PLAIN].commits[0]
    if report.target != report.p0 + 19:
        raise SystemExit(f"plain commit target not 19 periods after p0 ({report})")
    return plain_start


def halt_reads(script, plans, chain, cause, time_lost):
    """Status, results, interrupts and unlocked shadow banks after the halt."""
    pending = 0
    for plan in plans:
        run = chain.runs[plan.chan]
        report = run.commits[-1]
        if report.outcome != OUTCOME_ABORTED or report.cause != cause:
            raise SystemExit(f"channel {plan.chan}: the model does not abort the commit ({report})")
        status = run.status & ~STATUS_DONE
        expected = (STATUS_HALTED | HALT_STATUS[cause] | STATUS_ABORTED
                    | (STATUS_BANK if plan.chan == PLAIN else 0) | (STATUS_ENGINE if plan.engine else 0))
        if status != expected:
            raise SystemExit(f"channel {plan.chan}: model status 0x{status:x}, the specification gives "
                             f"0x{expected:x}")
        script.read(regs.channel(plan.chan, regs.STATUS), status, STATUS_CHECKED)
        script.read(regs.channel(plan.chan, RESULT), report.result_word())
        script.read(regs.channel(plan.chan, RCFG_STATE), 0, RCFG_BUSY)
        pending |= 1 << plan.chan
    script.read(CHAN_PENDING0, pending, pending)
    script.read(CHAN_STATUS, 1, 1)
    script.read(ERROR_STATUS, int(time_lost), 1)
    script.add("IQ", IRQ_CHANNEL | (IRQ_ERROR if time_lost else 0), IRQ_CHECKED)

    # Banked writes are taken again, and the causes are cleared for the second phase
    for plan in plans:
        script.write(regs.channel(plan.chan, regs.SPACING), plan.spacing)
        script.write(regs.channel(plan.chan, regs.STATUS), STICKY)
    script.write(CHAN_PENDING0, pending)
    script.write(ERROR_STATUS, 1)
    script.add("K", 100)
    script.add("IQ", 0, IRQ_CHECKED)


def build(kind, halt_commands, restart_after, sample_reset=False, far_target=False):
    """kind names the halt for the log. halt_commands(script, halt_block) writes the halt itself, restart_after
    is the number of blocks from the halt to the second start (from the reset for a sample reset), and
    far_target keeps the plain commit pending while its channel runs on before the halt."""
    args = arguments()
    cause = {"reset": 3, "lost words": 3, "overrun": 2}[kind]
    out = Path(args.out)
    grid = EpochGrid(first=45000, period=40920)
    milliseconds = 40.0
    words, truth = make_samples(out, args.seed, milliseconds)
    bit_start, halt = place_phase_one(words, truth, grid)
    plain_start = place_far_target(words, truth, grid, bit_start, halt) if far_target else None
    plans = phase_one_plans(truth, bit_start, halt, cause, plain_start)
    last_one = max(index for index in range(grid.first_index, grid.first_index + 64)
                   if grid.tick(index) < 512 * (halt - GRID_MARGIN))
    if last_one < grid.first_index + FIRST_EPOCHS - 1:
        raise SystemExit(f"halt at block {halt} leaves too few epochs before it")
    chain = run_chain(words, truth, grid, plans, halt + 4)
    report = chain.runs[GUARDED].commits[0]
    if report.complete_block is None or report.complete_block >= halt - 40 or report.counted:
        raise SystemExit(f"guard window not open at the halt, or an integration counted in it ({report})")
    units = chain.epoch_units(last_one)
    print(f"{kind}: guarded stamp {GUARD_STAMP}, bit start {bit_start}, window from block {report.complete_block}, "
          f"halt at block {halt}, {len(units)} epochs before it")

    script = Script()
    script.add("I")
    script.add("G", 2)
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    script.write(CHAN_ENABLE, 1)
    script.write(CHAN_MASK0, (1 << PLAIN) | (1 << GUARDED))
    script.write(ERROR_ENABLE, 1)
    script.grid(grid)
    script.start_channels(plans, grid)

    # Guarded commit, and the grid stopped after its last epoch is fixed
    guarded = plans[1]
    script.program_channel(replace(guarded, loop=guard_bank(guarded).loop))
    script.write(regs.channel(GUARDED, GUARD_CFG), GUARD_LEN)
    script.add("CB", GUARDED, CMD_GUARDED, GUARD_STAMP, 0)
    script.add("T", grid.tick(last_one - 1) + 4096)
    script.write(EPOCH_CTRL, 0)
    script.add("U", len(units), UNIT_WAIT)

    # Window open, its commit-done cause cleared so that the halt alone raises the interrupt
    script.add("T", 512 * (report.complete_block + 8))
    script.read(regs.channel(GUARDED, regs.STATUS), (1 << 6) | STATUS_DONE, (1 << 6) | STATUS_DONE)
    script.write(regs.channel(GUARDED, regs.STATUS), STATUS_DONE)
    script.write(CHAN_PENDING0, (1 << PLAIN) | (1 << GUARDED))
    script.add("K", 100)
    script.add("IQ", 0, IRQ_CHECKED)

    # Plain commit and the halt right after its acceptance
    plain = plans[0]
    script.program_channel(shadow_of(plain, plain.commits[0].config))
    script.add("CB", PLAIN, CMD_COMMIT, halt, 0)
    halt_commands(script, halt)
    script.add("K", 20_000)
    halt_reads(script, plans, chain, cause, cause == 3)

    # Second phase: each channel starts into its other bank, from a block after the halt
    if sample_reset:
        script.add("T", 2048)
        script.read(TIME_STATUS, 1, 0x3)
        first_block = 0
    else:
        first_block = halt
    restart = first_block + restart_after
    grid_two = EpochGrid(first=512 * (restart + 80), period=40920, first_index=last_one + 1)
    banks = {PLAIN: 0, GUARDED: 1}
    second = [replace(plan_channel(truth, name, chan=plan.chan, engine=plan.engine, block=restart + offset),
                      bank=banks[plan.chan]) for offset, (plan, name) in enumerate(zip(plans, ("L1CA-A", "L1CA-B")))]
    commit_block = restart + 200
    plain_two = [CommitPlan(commit_block, bank_of(second[0], spacing=PLAIN_SPACING)),
                 CommitPlan(commit_block + SECOND_GUARD, guard_bank(second[0]), guarded=True, guard_len=GUARD_LEN)]
    second[0] = replace(second[0], commits=plain_two)
    second[1] = replace(second[1], commits=[CommitPlan(commit_block + 12, bank_of(second[1], spacing=PLAIN_SPACING))])
    last_two = grid_two.first_index + SECOND_EPOCHS - 1
    last_block = (grid_two.tick(last_two) >> 9) + 1
    if 512 * (last_block + 8) > 40920 * milliseconds:
        raise SystemExit("the sample file is too short for the second phase")
    chain_two = run_chain(words, truth, grid_two, second, last_block)
    units_two = chain_two.epoch_units(last_two)

    script.read(NEXT_INDEX, grid_two.first_index)
    script.grid(grid_two)
    script.start_channels(second, grid_two)
    script.program_channel(replace(second[0], spacing=PLAIN_SPACING))
    script.add("CB", PLAIN, CMD_COMMIT, commit_block, 0)
    script.program_channel(replace(second[1], spacing=PLAIN_SPACING))
    script.add("CB", GUARDED, CMD_COMMIT, commit_block + 12, 0)

    # A guarded commit on the other channel, once its plain commit has been copied forward
    done = chain_two.runs[PLAIN].commits[0].complete_block
    if done is None or done + READY_MARGIN >= commit_block + SECOND_GUARD - 1:
        raise SystemExit(f"plain commit of the second phase ends at block {done}, too late")
    script.add("T", 512 * (done + READY_MARGIN))
    script.program_channel(replace(second[0], loop=guard_bank(second[0]).loop))
    script.write(regs.channel(PLAIN, GUARD_CFG), GUARD_LEN)
    script.add("CB", PLAIN, CMD_GUARDED, commit_block + SECOND_GUARD, 0)
    script.add("N", (grid_two.tick(last_two) - 512 * restart + 8192) * CYCLES_PER_TICK)
    for plan in second:
        status_reads(script, chain_two.runs[plan.chan], plan, True)
    script.save(out / "script.txt")
    save_units(out / "expect.txt", units + units_two)
    (out / "model_trace.txt").write_text("\n".join(chain.trace + chain_two.trace) + "\n")
    for plan in second:
        for commit in chain_two.runs[plan.chan].commits:
            print(f"second phase: channel {plan.chan} stamp {commit.stamp} target {commit.target} "
                  f"complete {commit.complete_block} outcome {commit.outcome}")
    print(f"{kind}: restart at block {restart}, {len(units) + len(units_two)} units expected")
