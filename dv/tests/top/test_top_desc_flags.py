"""Descriptor checks of flag combinations with a bad ctx_addr (tc_desc_flag_ctx.py)."""

import pytest

import amp_sim


@pytest.mark.parametrize("config", (1, 0))
def test_top_desc_flags_ctx(top_build, config):
    amp_sim.run(top_build(config), "tc_desc_flag_ctx", "TcDescFlagCtx", {"config": config},
                seed=161 + config, name=f"desc_flags_ctx_cfg{config}")
