"""Python access to the C reference model through ctypes."""

import ctypes
import os
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SOURCE = ROOT / "dv" / "model" / "brc_model.c"
HEADER = ROOT / "dv" / "model" / "brc_model.h"
LIBRARY = ROOT / "build" / "model" / "libbrc_model.so"

N_MAX = 512
PAR_MAX = 48
LLR_LEN = 5120

CLEAN = 0
CORRECTED = 1
FAILED = 2
TOO_MANY_ERASURES = 3

SymbolArray = ctypes.c_int * N_MAX
LlrArray = ctypes.c_int * LLR_LEN
ParArray = ctypes.c_int * PAR_MAX
PolyArray = ctypes.c_int * (PAR_MAX + 1)


def _build():
    """Compile the model into a shared library when the source is newer."""
    newest = max(SOURCE.stat().st_mtime, HEADER.stat().st_mtime)
    if LIBRARY.exists() and LIBRARY.stat().st_mtime >= newest:
        return
    LIBRARY.parent.mkdir(parents=True, exist_ok=True)
    command = [os.environ.get("CC", "gcc"), "-O2", "-Wall", "-Wextra", "-std=c99", "-shared",
               "-fPIC", "-o", str(LIBRARY), str(SOURCE), "-lm"]
    subprocess.run(command, check=True)


_build()
_lib = ctypes.CDLL(str(LIBRARY))


def _symbols(values):
    array = SymbolArray()
    for index, value in enumerate(values):
        array[index] = int(value)
    return array


def _llrs(values):
    array = LlrArray()
    for index, value in enumerate(values):
        array[index] = int(value)
    return array


def encode(n, k, msg):
    cw = SymbolArray()
    rc = _lib.brc_model_encode(n, k, _symbols(msg), cw)
    return rc, list(cw[:n])


def metrics(n, thresh, llr):
    hard, rel, weak, erased = SymbolArray(), SymbolArray(), SymbolArray(), SymbolArray()
    _lib.brc_model_metrics(n, thresh, _llrs(llr), hard, rel, weak, erased)
    return list(hard[:n]), list(rel[:n]), list(weak[:n]), list(erased[:n])


def syndromes(n, k, word):
    syn = ParArray()
    rc = _lib.brc_model_syndromes(n, k, _symbols(word), syn)
    return rc, list(syn[:n - k])


def hard_decode(n, k, hard, erased):
    out = SymbolArray()
    err_count = ctypes.c_int()
    rho = ctypes.c_int()
    rc = _lib.brc_model_hard_decode(n, k, _symbols(hard), _symbols(erased), out,
                                    ctypes.byref(err_count), ctypes.byref(rho))
    return rc, list(out[:n]), err_count.value, rho.value


def soft_decode(n, k, eta, thresh, llr):
    out = SymbolArray()
    tv_index = ctypes.c_int()
    err_count = ctypes.c_int()
    eta_job = ctypes.c_int()
    rc = _lib.brc_model_soft_decode(n, k, eta, thresh, _llrs(llr), out, ctypes.byref(tv_index),
                                    ctypes.byref(err_count), ctypes.byref(eta_job))
    return rc, list(out[:n]), tv_index.value, err_count.value, eta_job.value


def soft_latency(n, k, eta_job, rho, p):
    return _lib.brc_model_soft_latency(n, k, eta_job, rho, p)


def channel(seed, kind, snr_centi_db, burst_param, n, k, cw):
    llr = LlrArray()
    errors = _lib.brc_model_channel(seed, kind, snr_centi_db, burst_param, n, k, _symbols(cw), llr)
    return errors, list(llr[:10 * n])
