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
        return {4: "boot", 16: "enterprise", 32: "wide"}[self.p]
