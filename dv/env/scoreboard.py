"""Scoreboard: keeps the expected image of the whole test memory (random background, what the
software wrote, what the model says the engine must write) and compares, per completed job,
every destination byte, every status record and the completion entry; at the end of the test it
compares the whole memory, so a missing, extra or misplaced write anywhere is caught. A job
that an AXI error or an abort ends (its allowed outcomes in the model) leaves each byte of its
output areas either as before or as the model says."""

from model.top_model import (CPL_OK, PKGC, Completion, StatusRecord, completion_mismatch,
                             failed_job_output, unpack_symbols)


class ScoreboardError(AssertionError):
    pass


class Scoreboard:
    def __init__(self, mem, memmap, log):
        self.mem = mem
        self.memmap = memmap
        self.log = log
        self.expected = bytearray(mem.mem)
        self.jobs_checked = 0
        self.codewords_checked = 0
        self.completions = []  # (queue, tag) in the order seen
        self.either = []  # (offset, bytes before, model bytes) of jobs ended by an error
        self.predict = None  # optional callable(qm, job) run before a completion is checked

    # -------------------------------------------------------------- expectations
    def host_write(self, addr, data):
        """Software writes host memory (descriptors, source data, zeroed rings)."""
        self.mem.write(addr, data)
        a = self._a(addr)
        self.expected[a:a + len(data)] = data

    def _a(self, addr):
        """Bus address to test-memory offset (the memory decodes the low bits only)."""
        return addr % self.mem.size

    def expect_job(self, job):
        d = job.desc
        job.before = []
        for lo, data in self._job_areas(job):
            job.before.append((lo, bytes(self.expected[lo:lo + len(data)]), data))
        if job.dst_bytes:
            a = self._a(d.dst)
            self.expected[a:a + len(job.dst_bytes)] = job.dst_bytes
        if job.records:
            rec = job.record_bytes()
            a = self._a(job.rec_addr)
            self.expected[a:a + len(rec)] = rec

    def _job_areas(self, job):
        out = []
        if job.dst_bytes:
            out.append((self._a(job.desc.dst), job.dst_bytes))
        if job.records:
            out.append((self._a(job.rec_addr), job.record_bytes()))
        return out

    def _either_or(self, job):
        """The job ended with an error: each output byte is the earlier one or the model's."""
        errs = []
        for lo, old, new in getattr(job, "before", []):
            self.expected[lo:lo + len(old)] = old
            self.either.append((lo, old, new))
            got = self.mem.read(lo, len(old))
            bad = [i for i in range(len(old)) if got[i] != old[i] and got[i] != new[i]]
            if bad:
                errs.append(f"{len(bad)} bytes at 0x{lo:x}+ neither as before nor as the model "
                            f"says (first at +0x{bad[0]:x}: 0x{got[bad[0]]:02x}, before "
                            f"0x{old[bad[0]]:02x}, model 0x{new[bad[0]]:02x})")
        if errs:
            self._fail(f"job tag 0x{job.tag:04x} (queue {job.queue}) ended by an error: "
                       + "; ".join(errs))

    def check_failed_job(self, job, decided, monitor):
        """A decode job ended by an AXI error or an abort, whose codewords 0..decided-1 were
        decided before the failure (failed_job_output): the data bytes and status records of
        the later codewords are as before the job and no W beat strobed a byte of them; a byte
        of an earlier codeword's data or record is as before or the model's (a burst cut by
        the failure may hold part of a record). The end-of-test image keeps the later
        codewords' bytes as before. Returns a list of mismatches."""
        errs = []
        base = self._a(job.desc.dst)
        old = {}
        for lo, before, _ in getattr(job, "before", []):
            for i, x in enumerate(before):
                old[lo + i] = x
        forbidden = []
        for off, model, may in failed_job_output(job, decided):
            lo = base + off
            got = self.mem.read(lo, len(model))
            was = bytes(old.get(lo + i, got[i]) for i in range(len(model)))
            rec = off >= job.rec_addr - job.desc.dst
            what = (f"record {(off - (job.rec_addr - job.desc.dst)) // 8}" if rec else
                    f"codeword {off // job.prof.cw_bytes}")
            if not may:
                forbidden.append((lo, lo + len(model), what))
                if got != was:
                    errs.append(f"{what} (decided after the failure or never) written at "
                                f"0x{lo:x}")
            else:
                bad = [i for i in range(len(model)) if got[i] not in (was[i], model[i])]
                if bad:
                    errs.append(f"{what}: {len(bad)} bytes neither as before nor as the model "
                                f"says (first at 0x{lo + bad[0]:x})")
        nb = monitor.nb
        ids = (PKGC["WC_DATA"], PKGC["WC_STATUS"])
        for b in monitor.w:
            if b.id not in ids or not b.strb:
                continue
            blo = self._a(b.lo)
            for lo, hi, what in forbidden:
                if blo < hi and blo + nb > lo and any(
                        b.strb >> i & 1 and lo <= blo + i < hi for i in range(nb)):
                    errs.append(f"W beat in cycle {b.cycle} strobes bytes of {what}")
        # The end-of-test image: the forbidden areas as before, whatever the model says.
        for i, (lo, before, new) in enumerate(self.either):
            if lo not in (base, self._a(job.rec_addr)):
                continue
            new = bytearray(new)
            for flo, fhi, _ in forbidden:
                for a in range(max(flo, lo), min(fhi, lo + len(before))):
                    new[a - lo] = before[a - lo]
            self.either[i] = (lo, before, bytes(new))
        return errs

    def resync(self):
        """After a reset in the middle of traffic the interrupted jobs' outputs are undefined:
        take the memory as it is as the new expected image."""
        self.expected = bytearray(self.mem.mem)

    # -------------------------------------------------------------- checks
    def check_completion(self, qm, job, raw):
        if self.predict is not None:
            self.predict(qm, job)
        cpl = Completion.unpack(raw)
        errs, out = completion_mismatch(job, cpl)
        exp = {"queue": qm.q, "phase": qm.phase, "reserved": 0}
        for name, val in exp.items():
            if getattr(cpl, name) != val:
                errs.append(f"{name} = {getattr(cpl, name)}, expected {val}")
        if not qm.sq_head_ok(job, cpl.sq_head):
            errs.append(f"sq_head = {cpl.sq_head} outside [{(job.sq_index + 1) % qm.sq_size}, "
                        f"{qm.sq_tail}] (descriptor at index {job.sq_index})")
        addr = self._a(qm.cq_entry_addr())
        self.completions.append((qm.q, cpl.tag))
        job.cpl = cpl
        if errs:
            self._fail(f"queue {qm.q} completion at CQ index {qm.cq_head} (0x{addr:x}) for job "
                       f"tag 0x{job.tag:04x}: " + "; ".join(errs))
        self.expected[addr:addr + len(raw)] = raw
        if out.status == CPL_OK or out.status == job.status:
            self.check_job_memory(job)
        else:
            self._either_or(job)
        self.jobs_checked += 1
        return cpl

    def check_job_memory(self, job):
        d = job.desc
        p = job.prof
        cwb = p.cw_bytes
        errs = []
        for c in range(d.count if job.dst_bytes else 0):
            lo = self._a(d.dst + c * cwb)
            got = self.mem.read(lo, cwb)
            want = job.dst_bytes[c * cwb:(c + 1) * cwb]
            self.codewords_checked += 1
            if got != want:
                errs.append(self._cw_diff(job, c, got, want))
        if job.records:
            for c, rec in enumerate(job.records):
                a = self._a(job.rec_addr + 8 * c)
                got = StatusRecord.unpack(self.mem.read(a, 8))
                if got != rec:
                    errs.append(f"record {c} at 0x{a:x}: got {got}, expected {rec}")
        if errs:
            shown = errs[:8] + ([f"... {len(errs) - 8} more"] if len(errs) > 8 else [])
            self._fail(f"job tag 0x{job.tag:04x} (queue {job.queue}, {p.name()}, "
                       f"{d.count} codewords, src 0x{d.src0:x}, dst 0x{d.dst:x}):\n  "
                       + "\n  ".join(shown))

    def _cw_diff(self, job, c, got, want):
        p = job.prof
        gs = unpack_symbols(got, p.stored, p.m)
        ws = unpack_symbols(want, p.stored, p.m)
        bad = [s for s in range(p.stored) if s >= len(gs) or s >= len(ws) or gs[s] != ws[s]]
        res = job.results[c] if job.results else None
        inj = getattr(job, "injected", None)
        inj_txt = f", injected errors at symbols {sorted(inj[c])}" if inj else ""
        dec = (f", model: {'correctable' if res.ok else 'uncorrectable reason %d' % res.reason}"
               if res else "")
        sample = ", ".join(f"s{s}: got 0x{gs[s]:x} want 0x{ws[s]:x}" for s in bad[:6]
                           if s < len(gs) and s < len(ws))
        part = ""
        if job.codewords:
            n_par = sum(1 for s in bad if s >= p.k)
            part = (f" ({len(bad) - n_par} message, {n_par} parity; symbols {p.k}.."
                    f"{p.stored - 1} are parity)")
        return (f"codeword {c}: {len(bad)} symbols differ{part} (first {sample}){inj_txt}{dec}")

    def check_all_memory(self):
        """Whole-memory compare against the expected image."""
        got = self.mem.mem
        if self.either:
            exp = bytearray(self.expected)
            for lo, old, new in self.either:
                part = got[lo:lo + len(old)]
                exp[lo:lo + len(old)] = bytes(g if g == n else o
                                              for g, o, n in zip(part, old, new))
        else:
            exp = self.expected
        if got == exp:
            return
        diffs = []
        i = 0
        n = len(got)
        while i < n and len(diffs) < 12:
            if got[i] != exp[i]:
                j = i
                while j < n and got[j] != exp[j]:
                    j += 1
                diffs.append(f"0x{i:x}..0x{j - 1:x} ({j - i} bytes, "
                             f"{self.memmap.name_of(i)})")
                i = j
            else:
                i += 1
        self._fail("memory differs from the expected image: " + "; ".join(diffs))

    def _fail(self, msg):
        self.log.error(msg)
        raise ScoreboardError(msg)
