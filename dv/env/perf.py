"""Measurement windows of the performance tests on the AXI monitor's handshake record."""

from model.top_model import PKGC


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
