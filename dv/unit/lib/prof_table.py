"""Profile-table driver: the flat prof_* ports of a unit harness, from the model's constants.

The table is written in the engine's drive phase and then held: the specification keeps a
profile's entries stable while codewords that use it are in flight, so a bench reloads the
table only when the unit is empty.
"""

from model.rs_model import pack_prof_table, prof_port_layout


class ProfTable:
    def __init__(self, engine, params, prefix="prof_"):
        self.engine = engine
        self.params = params
        self.handles = {name: getattr(engine.dut, prefix + name)
                        for name in prof_port_layout(params.p, params.t_max)}
        self.pending = None
        self.rows = []
        engine.add_agent(self)

    def load(self, rows):
        """rows: list of Profile or None, up to N_PROFILES; missing rows are invalid. Invalid
        rows carry random constants (only their state is meaningful)."""
        self.rows = list(rows) + [None] * (self.params.n_profiles - len(rows))
        self.pending = pack_prof_table(self.rows, self.params.p, self.params.t_max,
                                       self.params.n_profiles, invalid_fill=self.engine.rng)

    def valid_indices(self):
        return [i for i, r in enumerate(self.rows) if r is not None]

    def drive(self, cycle):
        if self.pending is not None:
            for name, value in self.pending.items():
                self.handles[name].value = value
            self.pending = None

    def sample(self, cycle):
        pass
