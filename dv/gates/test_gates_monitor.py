# =============================================================================
# test_gates_monitor.py : output classes and the unknown output check
# =============================================================================

from types import SimpleNamespace

import pytest
from cocotb.types import LogicArray

import gates_ports
from gates_monitor import OutputMonitor
from run_gates_unit import rtl_outputs


class Port:
    def __init__(self, text):
        self.value = LogicArray(text)


def exec_ports(**values):
    """Outputs of nfm_exec, known and quiet unless given."""
    names = rtl_outputs("nfm_exec")
    widths = {"exec_tag_flight_valid": 4, "exec_tag_flight_line": 4 * 13, "exec_write_line": 13}
    ports = {name: Port(values.get(name, "0" * widths.get(name, 1))) for name in names}
    return SimpleNamespace(**ports), names


def test_every_unit_table_names_real_outputs():
    for unit in gates_ports.QUALIFIED:
        control, payload = gates_ports.port_classes(unit, rtl_outputs(unit))
        assert payload and control
        assert all(valid in control for valid in payload.values())


def test_unknown_table_entry_is_refused():
    with pytest.raises(ValueError):
        gates_ports.port_classes("nfm_export", ["export_rcache_op_valid", "export_out_reserve"])


def test_control_output_unknown():
    dut, names = exec_ports(exec_out_reserve_return="x")
    monitor = OutputMonitor(dut, "nfm_exec", names)
    monitor.sample(0)
    assert list(monitor.failures) == ["exec_out_reserve_return"]


def test_payload_unknown_only_while_valid():
    dut, names = exec_ports(exec_write_line="x" * 13)
    monitor = OutputMonitor(dut, "nfm_exec", names)
    monitor.sample(0)
    assert not monitor.failures
    dut.exec_write_valid.value = LogicArray("1")
    monitor.sample(1)
    assert list(monitor.failures) == ["exec_write_line"]
    assert monitor.failures["exec_write_line"]["cycle"] == 1


def test_payload_lanes_follow_their_valid_bits():
    # Lane 2 of four 13-bit lines is unknown, lanes 0 and 3 are valid
    lines = "0" * 13 + "x" * 13 + "0" * 26
    dut, names = exec_ports(exec_tag_flight_line=lines, exec_tag_flight_valid="1001")
    monitor = OutputMonitor(dut, "nfm_exec", names)
    monitor.sample(0)
    assert not monitor.failures
    dut.exec_tag_flight_valid.value = LogicArray("0100")
    monitor.sample(1)
    assert list(monitor.failures) == ["exec_tag_flight_line[2]"]
