"""Base test: builds the environment, starts clocks and reset, runs the test's body under the
cycle watchdog; the environment's check_phase does the end-of-test checks."""

from pyuvm import uvm_test

from env.env import ErsEnv


class ErsBaseTest(uvm_test):
    budget_cycles = 400_000  # whole-test watchdog budget in core cycles

    def build_phase(self):
        self.env = ErsEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        try:
            env = self.env
            await env.start()
            env.watchdog.arm(self.budget_cycles, self.get_type_name())
            await self.body()
            env.watchdog.disarm()
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    async def bring_up(self, queues=(0,), sq_size=16, cq_size=16, weights=None):
        """Software bring-up: identify, shipped profiles valid, queues set up, engine on."""
        env = self.env
        await env.drv.identify()
        for p in env.profiles:
            await env.drv.wait_profile_valid(p)
        for q in queues:
            w = weights[q] if weights else 1
            await env.drv.setup_queue(q, sq_size, cq_size, weight=w,
                                      addr_ext=env.addr_ext.get(q, 0))
        await env.drv.enable()
        if env.sb.mem is not env.mem:
            raise AssertionError("scoreboard bound to another memory")

    async def run_jobs(self, q, jobs, batch=None):
        """Submit jobs as ring space allows (at most `batch` outstanding) and consume their
        completions."""
        drv = self.env.drv
        qm = drv.queues[q]
        limit = batch or (min(qm.sq_size, qm.cq_size) - 1)
        pending = list(jobs)
        while pending:
            room = min(qm.sq_free(), limit - len(qm.pending))
            if room > 0:
                await drv.submit(q, pending[:room])
                pending = pending[room:]
            else:
                await self.env.clk.core_cycles(200)
                await drv.poll(q)
        await drv.run_until_done([q])

    async def finish(self):
        """End of traffic: every queue drained and the engine idle."""
        env = self.env
        await env.drv.run_until_done()
        await env.clk.core_cycles(100)
        await env.drv.check_idle()
