"""Shipped configurations of Amphora-CDE (the values of rtl/pkg/amp_cfg_pkg.sv)."""

from dataclasses import dataclass


@dataclass(frozen=True)
class Config:
    """Every configuration-dependent size, named as in the configuration package."""

    name: str
    config_id: int
    num_cmp_lanes: int
    lane_bytes: int  # W, input bytes per cycle of one match-search lane
    num_inf_lanes: int
    num_queues: int
    axi_data_w: int
    hash_entries: int  # HE, buckets per lane
    hash_banks: int  # NB
    window_bytes: int  # WIN, largest match distance of the compressor
    tok_buf_tokens: int  # TB, tokens per token-buffer half
    max_rd_outstanding: int
    max_wr_outstanding: int
    num_perf_counters: int
    trace_entries: int
    # Values shared by both configurations.
    axi_addr_w: int = 48
    axi_id_w: int = 6
    axi_len_w: int = 8
    axi_max_burst_beats: int = 8
    axil_addr_w: int = 16
    axil_data_w: int = 32
    desc_cache_entries: int = 16
    inflate_hist_bytes: int = 32768
    copy_bytes_per_cycle: int = 16
    max_lanes_per_job: int = 4

    @property
    def W(self) -> int:
        return self.lane_bytes

    @property
    def NB(self) -> int:
        return self.hash_banks

    @property
    def HE(self) -> int:
        return self.hash_entries

    @property
    def WIN(self) -> int:
        return self.window_bytes

    @property
    def TB(self) -> int:
        return self.tok_buf_tokens

    @property
    def num_rd_requesters(self) -> int:
        # Descriptor fetch, the feeders, the inflate lanes, then the encoders' source re-read.
        return 1 + 2 * self.num_cmp_lanes + self.num_inf_lanes

    @property
    def num_wr_requesters(self) -> int:
        # Completion records, the encoders, the inflate lanes, then the job trace ring.
        return 1 + self.num_cmp_lanes + self.num_inf_lanes + 1

    @property
    def max_prime(self) -> int:
        """Largest prime_len a descriptor may carry (32768, and never above the window)."""
        return min(32768, self.window_bytes)


CONFIG_SERVER = 0
CONFIG_BRINGUP = 1
NUM_CONFIGS = 2

SERVER = Config(
    name="server",
    config_id=0,
    num_cmp_lanes=4,
    lane_bytes=8,
    num_inf_lanes=2,
    num_queues=64,
    axi_data_w=256,
    hash_entries=4096,
    hash_banks=16,
    window_bytes=32768,
    tok_buf_tokens=16384,
    max_rd_outstanding=64,
    max_wr_outstanding=32,
    num_perf_counters=48,
    trace_entries=512,
)

BRINGUP = Config(
    name="bringup",
    config_id=1,
    num_cmp_lanes=2,
    lane_bytes=4,
    num_inf_lanes=1,
    num_queues=4,
    axi_data_w=128,
    hash_entries=512,
    hash_banks=4,
    window_bytes=4096,
    tok_buf_tokens=4096,
    max_rd_outstanding=8,
    max_wr_outstanding=4,
    num_perf_counters=8,
    trace_entries=256,
)

CONFIGS = {"server": SERVER, "bringup": BRINGUP}


def get_config(name_or_id) -> Config:
    """Return a configuration by name ("server", "bringup") or identifier (0, 1)."""
    if isinstance(name_or_id, Config):
        return name_or_id
    if isinstance(name_or_id, int):
        for cfg in CONFIGS.values():
            if cfg.config_id == name_or_id:
                return cfg
        raise ValueError(f"unknown configuration {name_or_id}")
    return CONFIGS[name_or_id]
