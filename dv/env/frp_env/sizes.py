# =============================================================================
# sizes.py : receive buffer sizes of the full and reduced builds
# =============================================================================

from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SIZES_FILE = ROOT / "rtl" / "top" / "sizes.mk"

# Full sizes of the requirements, the defaults of frp_root_port
FULL_SIZES = {"PQ_HDRS": 64, "PQ_BYTES": 16384, "NPQ_HDRS": 64, "CPLQ_HDRS": 512,
              "CPL_RING_BYTES": 32768, "PQ1_HDRS": 32, "PQ1_BYTES": 8192, "NPQ1_HDRS": 32,
              "CPL_RING1_BYTES": 8192}


def reduced_sizes(path=SIZES_FILE):
    """Parameters of the reduced build, from the REDUCED_PARAMS line of the sizes file."""
    for line in Path(path).read_text().splitlines():
        name, _, value = line.partition(":=")
        if name.strip() != "REDUCED_PARAMS":
            continue
        pairs = [word.split("=", 1) for word in value.split()]
        if not pairs or any(len(pair) != 2 for pair in pairs):
            raise ValueError(f"{path}: REDUCED_PARAMS is not a list of NAME=value")
        sizes = {key: int(number) for key, number in pairs}
        unknown = sorted(set(sizes) - set(FULL_SIZES))
        if unknown:
            raise ValueError(f"{path}: unknown sizes {unknown}")
        return {**FULL_SIZES, **sizes}
    raise ValueError(f"{path}: no REDUCED_PARAMS line")
