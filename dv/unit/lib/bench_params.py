"""Parameters of a unit harness, read back from its par_* output ports."""

from dataclasses import dataclass


@dataclass(frozen=True)
class BenchParams:
    p: int
    t_max: int
    n_solvers: int
    n_profiles: int

    @classmethod
    def from_dut(cls, dut):
        return cls(p=int(dut.par_p.value), t_max=int(dut.par_t_max.value),
                   n_solvers=int(dut.par_n_solvers.value),
                   n_profiles=int(dut.par_n_profiles.value))

    @property
    def config(self):
        """Profile tables of the unit benches: the boot tables (t = 4 codes) for T_MAX = 4, the
        wide tables (the enterprise codes, with frame shapes of their own where a bench has
        them) for P = 32, else the enterprise tables."""
        if self.t_max == 4:
            return "boot"
        return "wide" if self.p == 32 else "enterprise"
