pzl_cpr
-------

To be written.
