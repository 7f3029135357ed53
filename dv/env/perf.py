"""Measurement windows of the performance tests on the AXI monitor's handshake record, and the
targets they are checked against, per configuration."""

import json

from env.config import REBUILD_UNITS, require_units, results_dir
from env.stimulus import rebuild_job, rebuild_positions
from model.top_model import PKGC

# The specification's targets (architecture chapter, "Targets and how they are measured"), by
# configuration: enterprise as the requirements give them, wide at twice the enterprise rates
# and the same latency (architecture chapter, "Configurations"). Boot has no performance target.
#   dec_bpc, dec_busy, dec_lat: RS(255,239) decode of 64 codewords with at most 8 errors: input
#                               bytes per cycle, AXI read busy, last R to first W (cycles);
#   dec223_bpc:                 RS(255,223) decode of 64 codewords with 16 errors each, back
#                               to back (every solver busy), input bytes per cycle;
#   enc_bpc:                    RS(255,239) encode, bytes written per cycle;
#   gf10_bpc:                   RS(528,514) decode, input bytes per cycle;
#   combine_bpc:                three-read combine-and-decode of RS(255,239), output bytes per
#                               cycle;
#   rbd223_bpc:                 rebuild of RS(255,223) with 32 erased positions, 64 codewords,
#                               input bytes per cycle (architecture chapter, "Rebuild path";
#                               wide at twice the enterprise rate as above).
TARGETS = {
    "enterprise": {"dec_bpc": 14.0, "dec_busy": 0.85, "dec_lat": 48, "enc_bpc": 15.0,
                   "gf10_bpc": 12.0, "combine_bpc": 4.5, "rbd223_bpc": 14.0},
    "wide": {"dec_bpc": 28.0, "dec_busy": 0.85, "dec_lat": 48, "dec223_bpc": 28.0,
             "enc_bpc": 30.0, "gf10_bpc": 24.0, "combine_bpc": 9.0, "rbd223_bpc": 28.0},
}


def target(env, name):
    """The configuration's target `name`; a configuration without that target cannot run the
    measurement, which fails (a check that cannot run fails)."""
    try:
        return TARGETS[env.cfg_name][name]
    except KeyError:
        raise AssertionError(f"no {name} target is specified for the {env.cfg_name} "
                             f"configuration") from None


def read_window(env, job, ids):
    """Data R beats of the job's source buffers on the given IDs: (first, last) cycles."""
    mon = env.monitor
    span = job.desc.count * job.prof.cw_bytes
    srcs = getattr(job, "srcs", [job.src])
    beats = [b for b in mon.r if b.id in ids
             and any(b.lo < s + span and b.hi > s for s in srcs)]
    if not beats:
        raise AssertionError(f"job 0x{job.tag:04x}: no data R beats seen")
    return beats[0].cycle, beats[-1].cycle


def write_window(env, job):
    mon = env.monitor
    lo, hi = job.dst, job.dst + job.desc.count * job.prof.cw_bytes
    beats = [b for b in mon.w if b.id == PKGC["WC_DATA"] and b.lo < hi and b.hi > lo]
    if not beats:
        raise AssertionError(f"job 0x{job.tag:04x}: no data W beats seen")
    return beats[0].cycle, beats[-1].cycle


def codeword_latencies(env, job):
    """Per codeword: last data R handshake of its source bytes to the W handshake carrying its
    first destination byte (the targets table's latency)."""
    mon = env.monitor
    cwb = job.prof.cw_bytes
    out = []
    for c in range(job.desc.count):
        rb = mon.r_beat_with(job.src + (c + 1) * cwb - 1, PKGC["RS_COPY0"])
        wb = mon.w_beat_with(job.dst + c * cwb, PKGC["WC_DATA"])
        if rb is None or wb is None:
            raise AssertionError(f"job 0x{job.tag:04x} codeword {c}: no R or W beat seen")
        out.append(wb.cycle - rb.cycle)
    return out


async def rebuild_perf(test, prof_idx, prof, n_list, target_bpc, target_lat=None,
                       json_name="perf_rbd.json", read_latency=2):
    """The rebuild targets (Architecture, "Rebuild path"): one rebuild job of 64 contiguous
    codewords of `prof` (written to profile prof_idx unless it is the shipped one there) with
    n_list random positions lost, no other error, at the test memory's fixed read latency and
    no backpressure: input bytes per cycle = 64 x cw_bytes / cycles from the job's first to
    last data R handshake; with target_lat, the last R to first W latency of every codeword
    (worst of 64) and of an isolated one-codeword job. Figures logged and written to json_name
    in the simulation's build folder; a missed target fails the test after they are written;
    wrong data always fails (the scoreboard)."""
    env = test.env
    rng = env.rng
    env.mem.set_read_latency(read_latency)
    await test.bring_up()
    if env.profiles.get(prof_idx) != prof:
        if not await env.drv.set_profile(prof_idx, prof):
            raise AssertionError(f"{prof.name()} refused by the commit check")
        env.profiles[prof_idx] = prof
    listed = rebuild_positions(rng, prof, n_list)
    big = rebuild_job(env, 0, 0x5D00, prof_idx, listed, [0] * 64, src_misalign=0,
                      dst_misalign=0)
    if not all(r.rebuilt for r in big.results):
        raise AssertionError("the model does not rebuild every codeword of the perf job")
    require_units(*REBUILD_UNITS)
    await env.drv.submit(0, [big])
    await env.drv.run_until_done([0], interval=100)
    first, last = read_window(env, big, (PKGC["RS_COPY0"],))
    cycles = last - first + 1
    res = {"profile": prof.name(), "erased": n_list + prof.punct, "read_latency": read_latency,
           "input_bytes_per_cycle": round(big.desc.count * prof.cw_bytes / cycles, 3),
           "window_cycles": cycles}
    misses = []
    if res["input_bytes_per_cycle"] < target_bpc:
        misses.append(f"input {res['input_bytes_per_cycle']} B/cycle < {target_bpc}")
    if target_lat is not None:
        lat = codeword_latencies(env, big)
        await env.clk.core_cycles(500)
        one = rebuild_job(env, 0, 0x5D01, prof_idx, listed, [0], src_misalign=0,
                          dst_misalign=0)
        await env.drv.submit(0, [one])
        await env.drv.run_until_done([0], interval=50)
        res.update({"latency_max_64": max(lat), "latency_min_64": min(lat),
                    "latency_isolated": codeword_latencies(env, one)[0],
                    "latency_all_64": lat})
        worst = max(res["latency_max_64"], res["latency_isolated"])
        if worst > target_lat:
            misses.append(f"latency {res['latency_max_64']} (64-codeword job worst), "
                          f"{res['latency_isolated']} (isolated) > {target_lat} cycles")
    await test.finish()
    res["targets_missed"] = misses
    for key, val in res.items():
        env.logger.info(f"PERF {key}: {val}")
    with open(results_dir() / json_name, "w") as fh:
        json.dump(res, fh, indent=1)
    if misses:
        raise AssertionError(f"PERF TARGET MISSED ({prof.name()}, {n_list + prof.punct} "
                             f"erased): " + "; ".join(misses))
