import os
import sys
import threading
import time
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.dont_write_bytecode = True
import run  # noqa: E402

# A job that waits must start this soon after a slot comes free.
START_BOUND = 2.0
WAITING = 0.3


@pytest.fixture
def job_server(tmp_path, monkeypatch):
    """The fifo of a job server that holds no tokens, as under make -j 2 while another target and
    the runner each hold a slot."""
    fifo = tmp_path / "jobserver"
    os.mkfifo(fifo)
    monkeypatch.setenv("MAKEFLAGS", f" -j2 --jobserver-auth=fifo:{fifo}")
    keeper = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
    yield fifo, keeper
    os.close(keeper)


def start_waiting(slots):
    """Starts a job that takes a slot; returns the event set when it has one, and what it took."""
    started = threading.Event()
    taken = []

    def job():
        taken.append(slots.acquire())
        started.set()

    threading.Thread(target=job, daemon=True).start()
    return started, taken


def unblock(keeper, started):
    """Ends a job still waiting, so that a failed test leaves no thread behind."""
    if not started.is_set():
        os.write(keeper, b"+")
        started.wait(START_BOUND)


def test_own_slot_reaches_a_waiting_job(job_server):
    _, keeper = job_server
    slots = run.Slots(2)
    assert slots.shared()
    first = slots.acquire()
    assert first is None

    started, taken = start_waiting(slots)
    assert not started.wait(WAITING), "a second job started with no slot free"

    released = time.monotonic()
    slots.release(first)
    ok = started.wait(START_BOUND)
    delay = time.monotonic() - released
    unblock(keeper, started)
    assert ok, f"the waiting job did not take the own slot within {START_BOUND} s"
    assert taken == [None], "the waiting job took a token, not the own slot"
    assert delay < START_BOUND
    slots.release(taken[0])


def test_token_reaches_a_waiting_job_and_goes_back(job_server):
    _, keeper = job_server
    slots = run.Slots(2)
    first = slots.acquire()

    started, taken = start_waiting(slots)
    assert not started.wait(WAITING)
    os.write(keeper, b"+")
    assert started.wait(START_BOUND), "the waiting job did not take the token"
    assert taken == [b"+"]

    slots.release(taken[0])
    assert os.read(keeper, 1) == b"+", "the token did not go back to the job server"
    slots.release(first)


def test_own_slot_after_a_release_with_nobody_waiting(job_server):
    _, keeper = job_server
    slots = run.Slots(2)
    slots.release(slots.acquire())
    assert slots.acquire() is None

    started, taken = start_waiting(slots)
    assert not started.wait(WAITING), "a stale wake-up started a job with no slot free"
    unblock(keeper, started)
    assert taken == [b"+"]


def test_limit_without_job_server(monkeypatch):
    monkeypatch.delenv("MAKEFLAGS", raising=False)
    slots = run.Slots(2)
    assert not slots.shared()
    first = slots.acquire()
    second = slots.acquire()
    assert (first, second) == (None, b"")

    started, taken = start_waiting(slots)
    assert not started.wait(WAITING), "a third job started over a limit of two"
    slots.release(second)
    assert started.wait(START_BOUND)
    slots.release(taken[0])
    slots.release(first)
