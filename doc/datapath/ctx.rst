pzl_ctx
-------

To be written.
