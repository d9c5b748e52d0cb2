"""RAM wrapper tests."""

import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Deposit
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import pmd_sim

CYCLES = 5000
SINGLE_PORT_SHAPES = [(64, 32), (40, 7)]
REGISTER_FILE_SHAPES = [(32, 16), (48, 72)]


def _address(rng, depth, hot):
    # Reuse a few addresses often, to revisit written words
    return rng.choice(hot) if rng.random() < 0.5 else rng.randrange(depth)


def _shape(dut):
    return int(os.environ["RAM_DEPTH"]), len(dut.read_data)


@cocotb.test()
async def single_port_random_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    depth, width = _shape(dut)
    hot = [rng.randrange(depth) for _ in range(4)]
    model = {}
    expected = None
    checked = collisions = 0
    dut.enable.value = 0
    dut.write_enable.value = 0
    dut.address.value = 0
    dut.write_data.value = 0
    Clock(dut.clk, 10, unit="ns").start(start_high=False)

    for cycle in range(CYCLES):
        # Drive one operation on the falling edge
        await FallingEdge(dut.clk)
        operation = rng.choices(["read", "write", "idle"], weights=[4, 4, 2])[0]
        address = _address(rng, depth, hot)
        data = rng.getrandbits(width)
        dut.enable.value = operation != "idle"
        dut.write_enable.value = operation == "write" or (operation == "idle" and rng.random() < 0.5)
        dut.address.value = address
        dut.write_data.value = data

        # Update the model as the rising edge will
        if operation != "idle":
            expected = model.get(address)
            if operation == "write":
                collisions += address in model
                model[address] = data

        # Compare the read port after the edge
        await RisingEdge(dut.clk)
        await ReadOnly()
        if expected is not None:
            actual = int(dut.read_data.value)
            assert actual == expected, f"cycle {cycle}: read {actual:#x}, expected {expected:#x}"
            checked += 1

        if cycle % 1000 == 999:
            dut._log.info("%d cycles, %d reads checked", cycle + 1, checked)

    dut._log.info("%d reads checked, %d writes over a written word", checked, collisions)
    assert checked > CYCLES // 2
    assert collisions > 0


@cocotb.test()
async def register_file_random_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    depth, width = _shape(dut)
    hot = [rng.randrange(depth) for _ in range(4)]
    model = {}
    expected = None
    checked = collisions = 0
    dut.write_enable.value = 0
    dut.read_enable.value = 0
    dut.write_address.value = 0
    dut.read_address.value = 0
    dut.write_data.value = 0
    Clock(dut.clk, 10, unit="ns").start(start_high=False)

    for cycle in range(CYCLES):
        # Drive both ports on the falling edge
        await FallingEdge(dut.clk)
        write = rng.random() < 0.5
        read = rng.random() < 0.6
        write_address = _address(rng, depth, hot)
        read_address = _address(rng, depth, hot)
        if write and read and rng.random() < 0.3:
            read_address = write_address
        data = rng.getrandbits(width)
        dut.write_enable.value = write
        dut.write_address.value = write_address
        dut.write_data.value = data
        dut.read_enable.value = read
        dut.read_address.value = read_address

        # Read before write, so a read of the written address returns the old word
        if read:
            expected = model.get(read_address)
            if write and read_address == write_address and read_address in model:
                collisions += 1
        if write:
            model[write_address] = data

        # Compare the read port after the edge
        await RisingEdge(dut.clk)
        await ReadOnly()
        if expected is not None:
            actual = int(dut.read_data.value)
            assert actual == expected, f"cycle {cycle}: read {actual:#x}, expected {expected:#x}"
            checked += 1

        if cycle % 1000 == 999:
            dut._log.info("%d cycles, %d reads checked", cycle + 1, checked)

    dut._log.info("%d reads checked, %d reads of a word being written", checked, collisions)
    assert checked > CYCLES // 2
    assert collisions > 0


async def _single_port_write_then_read(dut, address, data):
    dut.enable.value = 0
    dut.write_enable.value = 0
    dut.address.value = 0
    dut.write_data.value = 0
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    for write in (1, 0):
        await FallingEdge(dut.clk)
        dut.enable.value = 1
        dut.write_enable.value = write
        dut.address.value = address
        dut.write_data.value = data
    await FallingEdge(dut.clk)
    dut.enable.value = 0


@cocotb.test()
async def checker_flags_corrupt_read_data(dut):
    await _single_port_write_then_read(dut, 3, 0x55)
    await ReadOnly()
    assert int(dut.read_data.value) == 0x55

    # Corrupt the stored word behind the port, then read it again
    await FallingEdge(dut.clk)
    dut.memory[3].value = Deposit(0x2A)
    dut.enable.value = 1
    dut.write_enable.value = 0
    dut.address.value = 3
    for _ in range(4):
        await RisingEdge(dut.clk)


@cocotb.test()
async def checker_flags_address_beyond_depth(dut):
    depth, _ = _shape(dut)
    await _single_port_write_then_read(dut, 3, 0x55)

    dut.enable.value = 1
    dut.address.value = depth
    for _ in range(4):
        await RisingEdge(dut.clk)


@pytest.mark.parametrize(
    "testcase,message",
    [
        ("checker_flags_corrupt_read_data", "a_read_data"),
        ("checker_flags_address_beyond_depth", "a_read_address_range"),
    ],
)
def test_ram_checker_fires(testcase, message, capfd):
    # Each case must stop the simulation through the named assertion
    depth, width = SINGLE_PORT_SHAPES[1]
    with pytest.raises(AssertionError, match=testcase):
        pmd_sim.run(
            toplevel="pmd_ram_sp",
            sources=[
                "rtl/pmd_ram_sp.sv",
                "dv/sva/pmd_ram_checker.sv",
                "dv/sva/pmd_ram_sp_bind.sv",
            ],
            parameters={"DEPTH": depth, "WIDTH": width},
            build_name=f"ram_sp_{depth}x{width}",
            test_module="test_ram",
            testcase=testcase,
            extra_env={"RAM_DEPTH": str(depth)},
        )
    assert f"Assertion failed in pmd_ram_sp.u_ram_checker.{message}" in capfd.readouterr().out


@pytest.mark.parametrize("depth,width", SINGLE_PORT_SHAPES)
def test_ram_sp(depth, width):
    pmd_sim.run(
        toplevel="pmd_ram_sp",
        sources=["rtl/pmd_ram_sp.sv", "dv/sva/pmd_ram_checker.sv", "dv/sva/pmd_ram_sp_bind.sv"],
        parameters={"DEPTH": depth, "WIDTH": width},
        build_name=f"ram_sp_{depth}x{width}",
        test_module="test_ram",
        testcase="single_port_random_traffic",
        extra_env={"RAM_DEPTH": str(depth)},
    )


@pytest.mark.parametrize("depth,width", REGISTER_FILE_SHAPES)
def test_ram_1r1w(depth, width):
    pmd_sim.run(
        toplevel="pmd_ram_1r1w",
        sources=[
            "rtl/pmd_ram_1r1w.sv",
            "dv/sva/pmd_ram_checker.sv",
            "dv/sva/pmd_ram_1r1w_bind.sv",
        ],
        parameters={"DEPTH": depth, "WIDTH": width},
        build_name=f"ram_1r1w_{depth}x{width}",
        test_module="test_ram",
        testcase="register_file_random_traffic",
        extra_env={"RAM_DEPTH": str(depth)},
    )
