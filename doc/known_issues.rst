Known issues
============

