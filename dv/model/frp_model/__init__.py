# =============================================================================
# __init__.py : transaction-level reference model of the root port
# =============================================================================

from .config import Config  # noqa: F401
