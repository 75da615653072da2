"""Transaction-level reference model of Nuthatch-NPU.

Modules: ``nh_desc`` (constants from the Verilog headers, descriptor
encoders, ring placement), ``nh_model`` (the command-ring to memory-image
model), ``nh_checks`` (descriptor legality), ``nh_faults`` (fault manager
state), ``nh_numerics`` (accumulation and requantization), ``nh_dma_model``
(3-D transfers and the burst split rule) and ``nh_onnx_ref`` (independent
INT32 accumulators from onnxruntime).  Import with ``dv`` on ``sys.path``:
``from model import nh_desc, nh_model``.
"""
