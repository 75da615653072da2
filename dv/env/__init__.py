"""pyuvm verification environment of Nuthatch-NPU (one class per module).

Import with ``dv`` on ``sys.path``: ``from env.nh_env import NhEnv``.
"""
