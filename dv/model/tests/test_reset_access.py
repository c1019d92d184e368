import pytest

from mtmodel import tlm

LEAVE = 100


@pytest.fixture
def model():
    model = tlm.TopModel()
    model.reset(LEAVE - 6)
    model.left_reset(LEAVE)
    return model


def push(model, tag, setup, cycle, slverr):
    return model.apb(cycle, tlm.JOB_PUSH, True, tag, 0, slverr, setup)


@pytest.mark.parametrize("setup", [LEAVE - 1, LEAVE])
@pytest.mark.parametrize("cycle", [LEAVE + 1, LEAVE + 2])
def test_setup_on_or_before_leave_edge_has_no_effect(model, setup, cycle):
    assert not push(model, 5, setup, cycle, True)
    assert 5 not in model.queue
    assert not model.irq_status & tlm.IRQ_JOB_REJECT

    # the tag is still free
    assert not push(model, 5, cycle + 1, cycle + 2, False)
    assert 5 in model.queue


def test_setup_on_or_before_leave_edge_needs_pslverr(model):
    found = push(model, 5, LEAVE, LEAVE + 2, False)
    assert found and "without PSLVERR" in found[0]


def test_setup_after_leave_edge_completes_normally(model):
    assert not push(model, 6, LEAVE + 1, LEAVE + 2, False)
    assert 6 in model.queue

    # the tag is now in use
    assert not push(model, 6, LEAVE + 3, LEAVE + 4, True)
    assert model.irq_status & tlm.IRQ_JOB_REJECT


def test_setup_after_leave_edge_with_pslverr_is_an_error(model):
    found = push(model, 6, LEAVE + 1, LEAVE + 2, True)
    assert found and "PSLVERR 1, expected 0" in found[0]


def test_without_setup_edge_the_completion_edge_decides(model):
    assert not model.apb(LEAVE + 1, tlm.JOB_PUSH, True, 7, 0, True)
    assert 7 not in model.queue
    assert not model.apb(LEAVE + 2, tlm.JOB_PUSH, True, 7, 0, False)
    assert 7 in model.queue
