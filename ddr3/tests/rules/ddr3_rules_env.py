"""Rules unit bench: driver, monitor, model and scoreboard around ddr3_rules_tb."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ddr3_model.decode import Slot, pack_slots
from ddr3_model.defs import CMD_NAMES, FAULT_NAMES, default_config
from ddr3_model.layout import CFG_LAYOUT, CMD_LAYOUT, VIOL_LAYOUT, pack, unpack, unpack_array
from ddr3_model.rules import RulesModel, first_violation

E_LATENCY = 2  # pins cycle N is checked in E cycle N + 2
CMD_FIELDS = ("valid", "cmd", "rank_mask", "rank", "bank", "addr", "ap", "bc4", "cke_prev",
              "cke", "self_ref")


class Mismatch(AssertionError):
    pass


class RulesEnv:
    """Drives one DFI cycle per clock, steps the model, compares every E cycle."""

    def __init__(self, dut, watchdog_cycles: int = 200_000):
        self.dut = dut
        self.phases = int(dut.PHASES.value)
        self.ranks = int(dut.RANKS.value)
        self.row_w = int(dut.ROW_W.value)
        self.model = RulesModel(self.phases, self.ranks)
        self.expected = []  # per pins cycle: (fault vector, first violation, decoded)
        self.cycle = 0  # pins cycle being driven
        self.prev_cfg = default_config()
        self.errors = []
        self.watchdog_cycles = watchdog_cycles
        self.faults_seen = {}

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        self.dut.rst_ni.value = 0
        self._drive_idle()
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        # The cycle in which rst_ni is released is pins cycle 0; the E stage shows it in 2.
        self.model.reset()
        self.expected = []
        self.cycle = 0

    def _drive_idle(self):
        all_ranks = (1 << self.ranks) - 1
        idle = [Slot(cke=0, cs_n=all_ranks)] * self.phases
        self.dut.dfi_slot_i.value = pack_slots(idle, self.ranks, self.row_w)
        self.dut.dfi_reset_n_i.value = 1
        self.dut.cfg_i.value = pack(CFG_LAYOUT, default_config())

    async def reset_in_operation(self):
        """rst_ni low for one cycle: the model restarts as the design does."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()
        self.expected = []
        self.cycle = 0

    async def cycle_step(self, slots, reset_n: int, cfg):
        """Drive pins cycle N at the falling edge of cycle N; compare E cycle N."""
        if self.cycle > self.watchdog_cycles:
            raise Mismatch("cycle watchdog: the bench ran past its cycle budget")
        dut = self.dut
        dut.dfi_slot_i.value = pack_slots(slots, self.ranks, self.row_w)
        dut.dfi_reset_n_i.value = reset_n
        # The D stage of pins cycle N - 1 runs now: it takes the configuration of that cycle.
        dut.cfg_i.value = pack(CFG_LAYOUT, self.prev_cfg)
        self.prev_cfg = cfg
        decoded, raw, violations = self.model.step(slots, reset_n, cfg)
        enabled = raw & cfg.fault_en
        self.expected.append((enabled, first_violation(violations, cfg.fault_en), decoded))
        self._compare()
        self.cycle += 1
        await FallingEdge(dut.clk_i)

    def _compare(self):
        index = self.cycle - E_LATENCY
        dut = self.dut
        got_fault = int(dut.fault_o.value)
        if index < 0:
            if got_fault:
                self._error(f"E cycle {self.cycle}: fault {got_fault:#x} before any command")
            return
        fault, viol, decoded = self.expected[index]
        for code in range(len(FAULT_NAMES)):
            if (fault >> code) & 1:
                self.faults_seen[code] = self.faults_seen.get(code, 0) + 1
        if got_fault != fault:
            self._error(f"pins cycle {index}: fault vector {self._names(got_fault)} expected "
                        f"{self._names(fault)}")
        if fault:
            got = unpack(VIOL_LAYOUT, int(dut.viol_o.value))
            slot_cmd = decoded[viol.slot]
            want = {"code": viol.code, "rank": viol.rank, "bank": slot_cmd.bank,
                    "cmd": slot_cmd.cmd, "slot": viol.slot, "addr": slot_cmd.addr,
                    "shortfall": viol.shortfall}
            if got != want:
                self._error(f"pins cycle {index}: violation {got} expected {want}")
        got_cmds = unpack_array(CMD_LAYOUT, int(dut.cmd_o.value), self.phases)
        for slot, (got, want) in enumerate(zip(got_cmds, decoded)):
            want_fields = {name: getattr(want, name) for name in CMD_FIELDS}
            got_fields = {name: got[name] for name in CMD_FIELDS}
            if got_fields != want_fields:
                self._error(f"pins cycle {index} slot {slot}: decoded {self._cmd(got_fields)} "
                            f"expected {self._cmd(want_fields)}")

    @staticmethod
    def _names(vector: int) -> str:
        return "{" + ",".join(n for c, n in enumerate(FAULT_NAMES) if (vector >> c) & 1) + "}"

    @staticmethod
    def _cmd(fields: dict) -> str:
        text = dict(fields)
        text["cmd"] = CMD_NAMES[text["cmd"]] if text["cmd"] < len(CMD_NAMES) else text["cmd"]
        return str(text)

    def _error(self, message: str):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    async def flush(self, cfg=None):
        """Idle deselect cycles until every driven cycle has been compared."""
        cfg = cfg or self.prev_cfg
        all_ranks = (1 << self.ranks) - 1
        cke = (1 << self.ranks) - 1
        for _ in range(E_LATENCY + 1):
            await self.cycle_step([Slot(cke=cke, cs_n=all_ranks)] * self.phases, 1, cfg)

    def check(self, what: str):
        if self.errors:
            raise Mismatch(f"{what}: {len(self.errors)} mismatches, first: {self.errors[0]}")
