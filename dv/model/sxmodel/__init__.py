"""Bit-exact transaction-level model of the inline LDPC decoding block."""

from .job import Job, JobParams, derive, pack_descriptor, unpack_descriptor
from .block import Block, Config, JobResult
from .decoder import decode_block

__all__ = [
    "Block",
    "Config",
    "Job",
    "JobParams",
    "JobResult",
    "decode_block",
    "derive",
    "pack_descriptor",
    "unpack_descriptor",
]
