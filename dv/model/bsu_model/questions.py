"""Cases that the interface specification leaves open."""


class SpecQuestion(Exception):
    """Raised when a scene reaches a case the specification does not settle.

    Scenes must stay clear of these, because the model would have to guess
    what the block does.
    """
